// Engine testbench: drives segment streams from a stimulus file and dumps every step
module srdc_engine_tb;
  import srdc_pkg::*;

  localparam int unsigned MaxCols = 16384;
  localparam int unsigned TimeoutClocks = 2000;

  logic                     clk;
  logic                     rst_n;
  logic                     flush;
  logic                     blk_room;
  logic                     col_valid;
  logic                     col_ready;
  eq_col_t                  col;
  logic                     col_sos;
  seg_hdr_t                 hdr;
  logic                     col_eos;
  logic                     stp_valid;
  logic                     stp_pad;
  surv_t    [NumStates-1:0] stp_row;
  logic                     stp_erase;
  logic     [   StateW-1:0] stp_best;
  logic                     stp_first;
  seg_hdr_t                 stp_hdr;
  logic                     stp_last;

  srdc_engine dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .blk_room_i (blk_room),
      .col_valid_i(col_valid),
      .col_ready_o(col_ready),
      .col_i      (col),
      .col_sos_i  (col_sos),
      .hdr_i      (hdr),
      .col_eos_i  (col_eos),
      .stp_valid_o(stp_valid),
      .stp_pad_o  (stp_pad),
      .stp_row_o  (stp_row),
      .stp_erase_o(stp_erase),
      .stp_best_o (stp_best),
      .stp_first_o(stp_first),
      .stp_hdr_o  (stp_hdr),
      .stp_last_o (stp_last)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int dump;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Output room, taken away for random spans when the case asks for it
  int unsigned room_low_pct = 0;
  int unsigned room_span = 1;
  int unsigned room_left = 0;
  int unsigned room_waits = 0;
  logic room_q;

  always @(negedge clk) begin
    if (room_left == 0) begin
      blk_room  = $urandom_range(99) >= room_low_pct;
      room_left = $urandom_range(room_span, 1);
    end
    room_left--;
  end

  always @(posedge clk) begin
    room_q <= blk_room;
    if (rst_n && !flush && col_valid && dut.u_ctl.slot_pos_q == '0) begin
      if (col_ready && !room_q) $error("block started without output room");
      if (!col_ready && dut.u_ctl.in_seg_q) room_waits++;
    end
  end

  // Step dump
  always @(posedge clk) begin
    if (rst_n && stp_valid) begin
      if (stp_pad) begin
        $fdisplay(dump, "P %0d", cycle);
      end else begin
        string line;
        line = $sformatf(
            "S %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            stp_first,
            stp_last,
            stp_erase,
            stp_best,
            stp_hdr.tag,
            stp_hdr.conv,
            stp_hdr.init_state
        );
        for (int s = 0; s < NumStates; s++) line = {line, $sformatf(" %0d", stp_row[s].dec)};
        for (int s = 0; s < NumStates; s++) line = {line, $sformatf(" %0d", stp_row[s].rdec)};
        for (int s = 0; s < NumStates; s++) line = {line, $sformatf(" %0d", stp_row[s].dm)};
        $fdisplay(dump, "%s", line);
      end
    end
    if (rst_n && flush) begin
      $fdisplay(dump, "F %0d", cycle);
    end
    if (rst_n && col_valid && col_ready && !flush) begin
      $fdisplay(dump, "I %0d %0d %0d %0d %0d %0d", cycle, col_sos, col_eos, int'(col.y0),
                int'(col.y1), col.erase);
    end
  end

  // Stimulus
  int stim;
  int num_segments;
  int seg_idle;
  int seg_first;
  int seg_conv;
  int seg_init;
  int seg_tag;
  int seg_cols;
  int seg_abort;
  int seg_abort_at;
  int taps[2][7];
  int col_gap[MaxCols];
  int col_y0[MaxCols];
  int col_y1[MaxCols];
  int col_erase[MaxCols];

  task automatic read_ints(output int value);
    int code;
    code = $fscanf(stim, "%d", value);
    if (code != 1) begin
      $fatal(1, "stimulus file ends early");
    end
  endtask

  // Inputs change on the falling edge, so ready seen here decides the next rising edge
  task automatic wait_taken();
    int waited = 0;
    while (!col_ready) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutClocks) begin
        $fatal(1, "column not taken within %0d clocks", TimeoutClocks);
      end
    end
    @(negedge clk);
  endtask

  task automatic idle_clocks(int count);
    col_valid = 1'b0;
    col_sos   = 1'b0;
    col_eos   = 1'b0;
    repeat (count) @(negedge clk);
  endtask

  function automatic seg_hdr_t make_header();
    seg_hdr_t value;
    value            = '0;
    value.has_slot   = 1'b1;
    value.slot       = SlotW'(seg_tag);
    value.tag        = TagW'(seg_tag);
    value.seg_idx    = SegIdxW'(seg_tag);
    value.first      = seg_first[0];
    value.conv       = seg_conv[0];
    value.init_state = StateW'(seg_init);
    value.bank       = BankW'(seg_tag);
    for (int t = 0; t < NumTracks; t++) begin
      value.target[t].h0 = TapW'(taps[t][0]);
      value.target[t].h1 = TapW'(taps[t][1]);
      value.target[t].h2 = TapW'(taps[t][2]);
      value.target[t].g1 = TapW'(taps[t][3]);
      value.target[t].g2 = TapW'(taps[t][4]);
      value.target[t].p1 = NpW'(taps[t][5]);
      value.target[t].p2 = NpW'(taps[t][6]);
    end
    return value;
  endfunction

  task automatic abort_segment(int kind);
    idle_clocks(1);
    if (kind == 1) begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end else begin
      $fdisplay(dump, "R %0d", cycle);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  initial begin
    string stim_name;
    string dump_name;
    int tail_clocks;
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("dump=%s", dump_name)) begin
      $fatal(1, "usage: +stim=FILE +dump=FILE");
    end
    stim = $fopen(stim_name, "r");
    dump = $fopen(dump_name, "w");
    if (stim == 0 || dump == 0) begin
      $fatal(1, "cannot open %s or %s", stim_name, dump_name);
    end

    void'($value$plusargs("room_low_pct=%d", room_low_pct));
    void'($value$plusargs("room_span=%d", room_span));
    rst_n     = 1'b0;
    flush     = 1'b0;
    col_valid = 1'b0;
    col_sos   = 1'b0;
    col_eos   = 1'b0;
    col       = '0;
    hdr       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    read_ints(num_segments);
    for (int seg = 0; seg < num_segments; seg++) begin
      read_ints(seg_idle);
      read_ints(seg_first);
      read_ints(seg_conv);
      read_ints(seg_init);
      read_ints(seg_tag);
      read_ints(seg_cols);
      read_ints(seg_abort);
      read_ints(seg_abort_at);
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < 7; i++) read_ints(taps[t][i]);
      end
      if (seg_cols > MaxCols) begin
        $fatal(1, "segment of %0d columns is too long", seg_cols);
      end
      for (int k = 0; k < seg_cols; k++) begin
        read_ints(col_gap[k]);
        read_ints(col_y0[k]);
        read_ints(col_y1[k]);
        read_ints(col_erase[k]);
      end

      idle_clocks(seg_idle);
      for (int k = 0; k < seg_cols; k++) begin
        if (seg_abort != 0 && k == seg_abort_at) begin
          abort_segment(seg_abort);
          break;
        end
        if (k > 0 && col_gap[k] > 0) begin
          idle_clocks(col_gap[k]);
        end
        col_valid = 1'b1;
        col_sos   = (k == 0);
        col_eos   = (k == seg_cols - 1);
        col.y0    = YW'(col_y0[k]);
        col.y1    = YW'(col_y1[k]);
        col.erase = col_erase[k][0];
        hdr       = (k == 0) ? make_header() : 'x;
        wait_taken();
      end
      if (seg_abort != 0 && seg_abort_at >= seg_cols) begin
        idle_clocks(seg_abort_at - seg_cols);
        abort_segment(seg_abort);
      end
      col_valid = 1'b0;
      col_sos   = 1'b0;
      col_eos   = 1'b0;
      col       = 'x;
      hdr       = 'x;
    end

    if (!$value$plusargs("tail=%d", tail_clocks)) begin
      tail_clocks = 200;
    end
    repeat (tail_clocks) @(negedge clk);
    $fclose(dump);
    $fclose(stim);
    $display("srdc_engine_tb: %0d segments driven, %0d clocks, %0d clocks waiting for room",
             num_segments, cycle, room_waits);
    if (room_low_pct != 0 && room_waits == 0) $fatal(1, "no block waited for room");
    $finish;
  end

endmodule
