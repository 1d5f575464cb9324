// Testbench of the whole detector, driven by segment streams from a file
module srdc_det_tb;
  import srdc_pkg::*;

  localparam int unsigned Watchdog = 100000;
  localparam longint unsigned CycleBase = 20000;
  localparam longint unsigned CyclesPerLine = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  int unsigned seed = 1;
  int unsigned gap_pct = 15;
  int unsigned ready_pct = 90;
  int unsigned hold_from = 0;
  int unsigned hold_clocks = 0;
  int unsigned reset_clocks = 5;
  int unsigned quiet_clocks = 3;
  int unsigned claim_waits = 0;
  int unsigned engine_waits = 0;
  string run_dir = ".";

  logic eq_valid;
  logic rec_room, rec_claim;
  logic flush, flush_req;
  int unsigned flush_delay = 500;
  eq_beat_t eq_beat;
  seg_hdr_t eq_hdr;

  logic tvalid, tready, tlast;
  logic [AxisDataW-1:0] tdata;
  logic [AxisKeepW-1:0] tkeep;
  logic [AxisUserW-1:0] tuser;
  logic sector_done, overrun, obuf_overrun, flush_ack;
  sector_done_t sector_done_info;
  logic [2:0] overflow_cols;

  srdc_detector u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .eq_valid_i        (eq_valid),
      .eq_beat_i         (eq_beat),
      .eq_hdr_i          (eq_hdr),
      .rec_room_o        (rec_room),
      .rec_claim_i       (rec_claim),
      .m_axis_tvalid_o   (tvalid),
      .m_axis_tready_i   (tready),
      .m_axis_tdata_o    (tdata),
      .m_axis_tkeep_o    (tkeep),
      .m_axis_tlast_o    (tlast),
      .m_axis_tuser_o    (tuser),
      .sector_done_o     (sector_done),
      .sector_done_info_o(sector_done_info),
      .overflow_cols_o   (overflow_cols),
      .overrun_o         (overrun),
      .obuf_overrun_o    (obuf_overrun),
      .flush_req_i       (flush_req),
      .flush_ack_o       (flush_ack)
  );

  int fd_out, fd_done;
  int unsigned cycle = 0;
  longint unsigned cycle_limit = 0;
  int unsigned last_progress = 0;
  int unsigned packets = 0;
  int unsigned packets_base = 0;
  int unsigned overruns = 0;
  int unsigned obuf_overruns = 0;
  longint unsigned dropped = 0;
  longint unsigned beats_in = 0;
  bit stimulus_done = 1'b0;
  int unsigned sectors_in = 0;
  int unsigned sectors_sent = 0;
  int unsigned slots_opened = 0;
  int unsigned slots_done = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else if (cycle >= hold_from && cycle < hold_from + hold_clocks) begin
      tready <= 1'b0;
    end else begin
      tready <= $urandom_range(99) < ready_pct;
    end
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush) begin
      dropped <= dropped + overflow_cols;
      if (overrun) overruns <= overruns + 1;
      if (obuf_overrun) obuf_overruns <= obuf_overruns + 1;
      if (u_dut.ob_room != '1) engine_waits <= engine_waits + 1;
      if (tvalid && tready) begin
        $fwrite(fd_out, "%016x %02x %0d %06x\n", tdata, tkeep, tlast, tuser);
        last_progress <= cycle;
        if (tlast) begin
          packets <= packets + 1;
          if (packets >= sectors_sent)
            $fatal(1, "TLAST beat %0d with only %0d sectors sent", packets + 1, sectors_sent);
        end
      end
      if (sector_done) begin
        if (sector_done_info.has_slot) slots_done <= slots_done + 1;
        $fwrite(fd_done, "%0d %0d %0d %04x %02x %0d\n", cycle, sector_done_info.has_slot,
                sector_done_info.slot, sector_done_info.tag, sector_done_info.status,
                sector_done_info.columns);
      end
    end
  end

  // Datapath reset handshake as the sequencer expects it
  bit packet_open = 1'b0;
  bit acked = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && !flush && tvalid && tready) packet_open <= !tlast;
    if (rst_n) begin
      if (flush_ack && !flush_req) $error("flush_ack without flush_req");
      if (flush_ack && acked) $error("second flush_ack for one request");
      if (flush_ack && packet_open) $error("flush_ack with a packet open at the port");
      if ((flush_ack || acked) && sector_done)
        $error("sector_done in or after the flush_ack clock");
      if ((flush_ack || acked) && tvalid) $error("TVALID in or after the flush_ack clock");
    end
    acked <= rst_n && !flush && (acked || flush_ack);
  end

  // Stimulus
  task automatic read_header(int fd);
    int unsigned v[11];
    int t[14];
    int n;
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10]
    );
    if (n != 11) $fatal(1, "bad header line");
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        t[0],
        t[1],
        t[2],
        t[3],
        t[4],
        t[5],
        t[6],
        t[7],
        t[8],
        t[9],
        t[10],
        t[11],
        t[12],
        t[13]
    );
    if (n != 14) $fatal(1, "bad header taps");
    eq_hdr = '0;
    eq_hdr.empty = v[0][0];
    eq_hdr.has_slot = v[1][0];
    eq_hdr.slot = SlotW'(v[2]);
    eq_hdr.tag = TagW'(v[3]);
    eq_hdr.status = status_t'(v[4]);
    eq_hdr.seg_idx = SegIdxW'(v[5]);
    eq_hdr.first = v[6][0];
    eq_hdr.conv = v[7][0];
    eq_hdr.init_state = StateW'(v[8]);
    eq_hdr.llr_shift = LlrShiftW'(v[9]);
    eq_hdr.bank = BankW'(v[10]);
    for (int track = 0; track < NumTracks; track++) begin
      eq_hdr.target[track].h0 = TapW'(t[7*track+0]);
      eq_hdr.target[track].h1 = TapW'(t[7*track+1]);
      eq_hdr.target[track].h2 = TapW'(t[7*track+2]);
      eq_hdr.target[track].g1 = TapW'(t[7*track+3]);
      eq_hdr.target[track].g2 = TapW'(t[7*track+4]);
      eq_hdr.target[track].p1 = NpW'(t[7*track+5]);
      eq_hdr.target[track].p2 = NpW'(t[7*track+6]);
    end
  endtask

  task automatic read_beat(int fd);
    int v [17];
    int n;
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12],
        v[13],
        v[14],
        v[15],
        v[16]
    );
    if (n != 17) $fatal(1, "bad beat line");
    eq_beat = '0;
    eq_beat.sos = v[0][0];
    eq_beat.eos = v[1][0];
    eq_beat.last = v[2][0];
    eq_beat.ncol = NcolW'(v[3]);
    eq_beat.status = status_t'(v[4]);
    for (int i = 0; i < ColsPerBeat; i++) begin
      eq_beat.col[i].y0 = YW'(v[5+3*i]);
      eq_beat.col[i].y1 = YW'(v[6+3*i]);
      eq_beat.col[i].erase = v[7+3*i][0];
    end
  endtask

  initial begin
    int fd;
    string kind;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("dir=%s", run_dir));
    void'($value$plusargs("flush_delay=%d", flush_delay));
    void'($value$plusargs("hold_from=%d", hold_from));
    void'($value$plusargs("hold_clocks=%d", hold_clocks));
    void'($value$plusargs("reset_clocks=%d", reset_clocks));
    void'($value$plusargs("quiet_clocks=%d", quiet_clocks));
    void'($urandom(seed));
    fd = $fopen({run_dir, "/stim.txt"}, "r");
    fd_out = $fopen({run_dir, "/out.txt"}, "w");
    fd_done = $fopen({run_dir, "/done.txt"}, "w");
    if (fd == 0 || fd_out == 0 || fd_done == 0) $fatal(1, "cannot open files in %s", run_dir);

    // Cycle budget from the length of the stimulus
    begin
      string line;
      longint unsigned lines;
      lines = 0;
      while ($fgets(line, fd) != 0) lines++;
      $rewind(fd);
      cycle_limit = CycleBase + reset_clocks + quiet_clocks + flush_delay + hold_from + hold_clocks + lines * CyclesPerLine * 100 /
          (gap_pct >= 100 ? 1 : 100 - gap_pct) * 100 / (ready_pct == 0 ? 1 : ready_pct);
    end

    eq_valid = 1'b0;
    rec_claim = 1'b0;
    flush = 1'b0;
    flush_req = 1'b0;
    eq_beat = '0;
    eq_hdr = '0;
    // Zero clocks releases the reset before the first rising edge
    if (reset_clocks == 0) begin
      #2;
    end else begin
      repeat (reset_clocks) @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (quiet_clocks) @(negedge clk);

    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "H") begin
        read_header(fd);
        if (eq_hdr.first || eq_hdr.empty) begin
          sectors_in++;
          sectors_sent++;
        end
        // A sector holds its context slot until its closing beat leaves
        if (eq_hdr.first && eq_hdr.has_slot) begin
          while (slots_opened - slots_done >= NumSlots) @(negedge clk);
          slots_opened++;
        end
        // Every stream and every empty sector claims its dispatch record first, as the equalizer does
        while (!rec_room) begin
          claim_waits++;
          @(negedge clk);
        end
        rec_claim = 1'b1;
        @(negedge clk);
        rec_claim = 1'b0;
      end else if (kind == "F") begin
        // Datapath reset with sectors still in the engines
        repeat ($urandom_range(flush_delay)) @(negedge clk);
        flush_req = 1'b1;
        while (!flush_ack) @(negedge clk);
        @(negedge clk);
        flush_req = 1'b0;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        $fwrite(fd_out, "flush\n");
        sectors_in   = 0;
        packets_base = packets;
        slots_opened = slots_done;
      end else begin
        read_beat(fd);
        while ($urandom_range(
            99
        ) < gap_pct) begin
          eq_valid = 1'b0;
          @(negedge clk);
        end
        eq_valid = 1'b1;
        beats_in++;
        @(negedge clk);
        eq_valid = 1'b0;
      end
    end
    stimulus_done = 1'b1;
  end

  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (stimulus_done && packets - packets_base == sectors_in) begin
        repeat (50) @(negedge clk);
        $fwrite(fd_done, "overflow_cols %0d\n", dropped);
        $fwrite(fd_done, "overrun %0d\n", overruns);
        $fwrite(fd_done, "obuf_overrun %0d\n", obuf_overruns);
        $fwrite(fd_done, "claim_waits %0d\n", claim_waits);
        $fwrite(fd_done, "engine_waits %0d\n", engine_waits);
        $fclose(fd_out);
        $fclose(fd_done);
        $display(
            "srdc_det_tb: %0d beats in, %0d packets, %0d overruns, %0d columns dropped, %0d of %0d clocks",
            beats_in, packets, overruns, dropped, cycle, cycle_limit);
        $finish;
      end
      if (cycle - last_progress > Watchdog) begin
        $fatal(1, "no output for %0d clocks, %0d of %0d packets", Watchdog, packets, sectors_in);
      end
      if (cycle > cycle_limit) $fatal(1, "run still going after %0d clocks", cycle_limit);
    end
  end

endmodule
