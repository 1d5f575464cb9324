// Testbench of one engine input buffer, with overruns and a stalling engine
module srdc_inbuf_tb;
  import srdc_pkg::*;

  localparam int unsigned Watchdog = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  int unsigned seed = 1;
  int unsigned segments = 200;
  int unsigned max_cols = SegMaxCols;
  int unsigned gap_pct = 30;
  int unsigned ready_pct = 90;
  int unsigned stall_pct = 0;
  int unsigned stall_max = 0;
  int unsigned expect_overrun = 0;

  logic wr_valid, wr_sos, wr_eos, wr_overrun, hdr_push, hdr_full;
  eq_col_t [ColsPerBeat-1:0] wr_col;
  logic [NcolW-1:0] wr_ncol;
  seg_hdr_t hdr_in, hdr_out;
  logic [15:0] load;
  logic col_valid, col_ready, col_sos, col_eos;
  eq_col_t col;

  srdc_engine_inbuf u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (1'b0),
      .wr_valid_i  (wr_valid),
      .wr_col_i    (wr_col),
      .wr_ncol_i   (wr_ncol),
      .wr_sos_i    (wr_sos),
      .wr_eos_i    (wr_eos),
      .wr_overrun_o(wr_overrun),
      .hdr_push_i  (hdr_push),
      .hdr_i       (hdr_in),
      .hdr_full_o  (hdr_full),
      .load_o      (load),
      .col_valid_o (col_valid),
      .col_ready_i (col_ready),
      .col_o       (col),
      .col_sos_o   (col_sos),
      .hdr_o       (hdr_out),
      .col_eos_o   (col_eos)
  );

  typedef struct {
    eq_col_t col;
    bit sos;
    bit eos;
    int unsigned segment;
  } expect_t;

  expect_t pending[$][ColsPerBeat];
  int unsigned pending_ncol[$];
  expect_t expected[$];
  int unsigned cycle = 0;
  int unsigned last_take = 0;
  int unsigned taken = 0;
  int unsigned sent = 0;
  int unsigned overrun_segments = 0;
  int unsigned errors = 0;
  bit segment_overran = 1'b0;
  bit stimulus_done = 1'b0;

  localparam eq_col_t Erased = '{y1: '0, y0: '0, erase: 1'b1};

  // Written beats become expected columns, erased from the first beat that overran
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && wr_valid) begin
      bit dropped;
      dropped = wr_overrun;
      if (segment_overran && !wr_sos && !wr_overrun) begin
        $display("ERROR: beat written after its segment overran");
        errors <= errors + 1;
      end
      if (wr_overrun && (wr_sos || !segment_overran)) overrun_segments <= overrun_segments + 1;
      segment_overran <= wr_eos ? 1'b0 : (wr_sos ? wr_overrun : segment_overran || wr_overrun);
      for (int i = 0; i < pending_ncol[0]; i++) begin
        expect_t item;
        item = pending[0][i];
        if (dropped) item.col = Erased;
        expected.push_back(item);
      end
      void'(pending.pop_front());
      void'(pending_ncol.pop_front());
    end
  end

  // Engine side
  int unsigned stall_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      col_ready <= 1'b0;
    end else if (stall_left != 0) begin
      stall_left <= stall_left - 1;
      col_ready  <= 1'b0;
    end else if (stall_pct != 0 && $urandom_range(999) < stall_pct) begin
      stall_left <= $urandom_range(stall_max);
      col_ready  <= 1'b0;
    end else begin
      col_ready <= $urandom_range(99) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n && col_valid && col_ready) begin
      expect_t want;
      last_take <= cycle;
      taken <= taken + 1;
      if (expected.size() == 0) begin
        $display("ERROR: column taken that was never written");
        errors <= errors + 1;
      end else begin
        want = expected.pop_front();
        if (col != want.col || col_sos != want.sos || col_eos != want.eos) begin
          $display("ERROR: segment %0d column %p sos %0d eos %0d, expected %p sos %0d eos %0d",
                   want.segment, col, col_sos, col_eos, want.col, want.sos, want.eos);
          errors <= errors + 1;
        end
        if (col_sos && hdr_out.tag != TagW'(want.segment)) begin
          $display("ERROR: header of segment %0d, expected %0d", hdr_out.tag, want.segment);
          errors <= errors + 1;
        end
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("max_cols=%d", max_cols));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("expect_overrun=%d", expect_overrun));
    void'($urandom(seed));

    wr_valid = 1'b0;
    hdr_push = 1'b0;
    hdr_in   = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int s = 0; s < segments; s++) begin
      int unsigned cols;
      int unsigned beats;
      cols  = 1 + $urandom_range(max_cols - 1);
      beats = (cols + ColsPerBeat - 1) / ColsPerBeat;
      for (int b = 0; b < beats; b++) begin
        expect_t beat[ColsPerBeat];
        int unsigned ncol;
        ncol = (b == beats - 1) ? cols - b * ColsPerBeat : ColsPerBeat;
        while ($urandom_range(99) < gap_pct) @(negedge clk);
        if (b == 0) begin
          while (hdr_full) @(negedge clk);
        end
        for (int i = 0; i < ColsPerBeat; i++) begin
          wr_col[i].y0 = YW'($urandom);
          wr_col[i].y1 = YW'($urandom);
          wr_col[i].erase = ($urandom_range(19) == 0);
          beat[i].col = wr_col[i];
          beat[i].sos = (b == 0) && (i == 0);
          beat[i].eos = (b == beats - 1) && (i == ncol - 1);
          beat[i].segment = s;
        end
        wr_ncol = NcolW'(ncol);
        wr_sos = (b == 0);
        wr_eos = (b == beats - 1);
        hdr_push = (b == 0);
        hdr_in.tag = TagW'(s);
        pending.push_back(beat);
        pending_ncol.push_back(ncol);
        wr_valid = 1'b1;
        sent += ncol;
        @(negedge clk);
        wr_valid = 1'b0;
        hdr_push = 1'b0;
      end
    end
    stimulus_done = 1'b1;
  end

  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (stimulus_done && taken == sent) begin
        int unsigned failures;
        repeat (10) @(negedge clk);
        failures = errors;
        if (col_valid || load != 0) begin
          $display("ERROR: columns left over, load %0d", load);
          failures++;
        end
        if (expect_overrun != 0 && overrun_segments == 0) begin
          $display("ERROR: no overrun happened, the test missed its point");
          failures++;
        end
        if (expect_overrun == 0 && overrun_segments != 0) begin
          $display("ERROR: %0d segments overran", overrun_segments);
          failures++;
        end
        $display("srdc_inbuf_tb: %0d columns, %0d segments overran, %0d errors", taken,
                 overrun_segments, failures);
        if (failures != 0) $fatal(1, "FAIL");
        $display("PASS");
        $finish;
      end
      if (cycle - last_take > Watchdog) $fatal(1, "no column taken for %0d clocks", Watchdog);
    end
  end

endmodule
