// Unit testbench of srdc_eq2d, driven from a stimulus file and dumping every output beat
module tb_eq;
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
  `include "srdc_assert.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic fe_valid = 1'b0;
  fe_beat_t fe_beat = '0;
  ctx_t [NumSlots-1:0] ctx = '0;

  logic bank_req;
  logic bank_copy;
  logic [BankAddrW-1:0] bank_addr;
  logic bank_gnt;
  logic [31:0] bank_rdata;

  // Bank entries of bank_auto sectors, as the offset estimator would queue them
  srdc_est_pkg::seg_bank_t entry_q[$];
  logic seg_bank_valid;
  srdc_est_pkg::seg_bank_t seg_bank;
  logic seg_bank_pop;

  assign seg_bank_valid = (entry_q.size() != 0);
  assign seg_bank = seg_bank_valid ? entry_q[0] : '0;

  always @(posedge clk) begin
    if (rst_n && !flush && seg_bank_pop) void'(entry_q.pop_front());
  end

  logic eq_valid;
  eq_beat_t eq_beat;
  seg_hdr_t eq_hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic eb_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic eb_drop;

  always #1 clk = !clk;

  // Dispatch record places, taken away by a stall line
  logic rec_room = 1'b1;
  logic rec_claim;

  srdc_eq2d dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .fe_valid_i      (fe_valid),
      .fe_beat_i       (fe_beat),
      .ctx_i           (ctx),
      .bank_req_o      (bank_req),
      .bank_copy_o     (bank_copy),
      .bank_addr_o     (bank_addr),
      .bank_gnt_i      (bank_gnt),
      .bank_rdata_i    (bank_rdata),
      .seg_bank_valid_i(seg_bank_valid),
      .seg_bank_i      (seg_bank),
      .seg_bank_pop_o  (seg_bank_pop),
      .eq_valid_o      (eq_valid),
      .eq_beat_o       (eq_beat),
      .eq_hdr_o        (eq_hdr),
      .rec_room_i      (rec_room),
      .rec_claim_o     (rec_claim),
      .eb_lost_o       (eb_lost),
      .eb_drop_o       (eb_drop)
  );

  // Bank table port, granted at random
  int unsigned bank_reads = 0;
  logic [31:0] bank_mem[2][NumBanks*BankEntryWords];
  int unsigned gnt_percent = 100;

  always_ff @(posedge clk) begin
    bank_gnt <= ($urandom_range(99) < gnt_percent);
    if (bank_req && bank_gnt) begin
      bank_reads <= bank_reads + 1;
      bank_rdata <= bank_mem[bank_copy][bank_addr];
    end else begin
      bank_rdata <= $urandom;
    end
  end

  // Signed fields are widened by hand before printing
  function automatic int sx(logic [15:0] value, int width);
    return int'(value << (16 - width)) << 16 >>> (32 - width);
  endfunction

  // Output dump
  int out_fd;
  int done_count = 0;
  int done_offset = 0;
  longint unsigned cycle = 0;
  longint unsigned out_beats = 0;
  int unsigned max_fill = 0;

  // Clock of every data beat by sector tag, for the latency of each output beat
  longint unsigned arrival[int][int];
  int in_beat = 0;
  int out_beat = 0;
  int out_base = 0;
  longint unsigned max_latency = 0;

  // Drop marks of the elastic buffer. A beat can be dropped only while it is written, and only
  // once the buffer has been full, so a mark before that is wrong.
  always @(posedge clk) begin
    if (rst_n && !flush && eb_drop) begin
      if (!fe_valid || fe_beat.empty) begin
        $fatal(1, "drop mark at cycle %0d without a written beat", cycle);
      end
      if (32'(dut.u_elastic_buf.fill) < EbDepth && max_fill < EbDepth) begin
        $fatal(1, "drop mark at cycle %0d before the elastic buffer was full", cycle);
      end
    end
  end

  // Every stream and empty packet out must have been claimed, and no claim may be left over
  int unclaimed = 0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      unclaimed <= 0;
    end else begin
      if (eq_valid && eq_beat.sos && unclaimed == 0) begin
        $fatal(1, "stream at cycle %0d without a claimed record place", cycle);
      end
      unclaimed <= unclaimed + int'(rec_claim) - int'(eq_valid && eq_beat.sos);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && 32'(dut.u_elastic_buf.fill) > max_fill) begin
      max_fill <= 32'(dut.u_elastic_buf.fill);
    end
    if (rst_n && !flush && eq_valid) begin
      out_beats <= out_beats + 1;
      if (eq_beat.sos) begin
        $fwrite(out_fd, "H %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", eq_hdr.empty,
                eq_hdr.has_slot, eq_hdr.slot, eq_hdr.tag, eq_hdr.status, eq_hdr.seg_idx,
                eq_hdr.first, eq_hdr.conv, eq_hdr.init_state, eq_hdr.llr_shift, eq_hdr.bank);
        for (int t = 0; t < NumTracks; t++) begin
          $fwrite(out_fd, " %0d %0d %0d %0d %0d %0d %0d", sx(16'(eq_hdr.target[t].h0), TapW), sx(
                  16'(eq_hdr.target[t].h1), TapW), sx(16'(eq_hdr.target[t].h2), TapW), sx(
                  16'(eq_hdr.target[t].g1), TapW), sx(16'(eq_hdr.target[t].g2), TapW), sx(
                  16'(eq_hdr.target[t].p1), NpW), sx(16'(eq_hdr.target[t].p2), NpW));
        end
        $fwrite(out_fd, "\n");
      end
      $fwrite(out_fd, "O %0d %0d %0d %0d %0d", eq_beat.sos, eq_beat.eos, eq_beat.last,
              eq_beat.ncol, eq_beat.status);
      for (int c = 0; c < ColsPerBeat; c++) begin
        $fwrite(out_fd, " %0d %0d %0d", sx(16'(eq_beat.col[c].y0), YW), sx(
                16'(eq_beat.col[c].y1), YW), eq_beat.col[c].erase);
      end
      $fwrite(out_fd, "\n");
      if (eq_beat.last) begin
        done_count <= done_count + 1;
      end

      if (!eq_hdr.empty) begin
        if (eq_beat.sos) begin
          out_beat = 0;
          out_base = eq_hdr.first ? 0 : int'(eq_hdr.seg_idx) * BodyBeats - WarmBeats;
        end
        // Body beats only, warm-up and tail columns are read again for a neighbour
        if ((eq_hdr.first ? out_beat < BodyBeats : out_beat >= WarmBeats && out_beat < WarmBeats + BodyBeats)
            && arrival.exists(
                int'(eq_hdr.tag)
            ) && arrival[int'(eq_hdr.tag)].exists(
                out_base + out_beat
            ) && cycle - arrival[int'(eq_hdr.tag)][out_base+out_beat] > max_latency) begin
          max_latency = cycle - arrival[int'(eq_hdr.tag)][out_base+out_beat];
        end
        out_beat++;
      end
    end
  end

  // Bank flip per slot, so a sector can change bank at every segment as the offset estimator would
  logic [NumSlots-1:0] bank_flip = '0;

  initial begin
    force dut.u_ctrl.seg_bank = dut.u_ctrl.bank_init_q
        ^ BankW'(dut.u_ctrl.seg_q[0] && bank_flip[dut.u_ctrl.sec_slot_q]);
  end

  // Coefficients of every beat that enters the FIR window, with +coefs
  logic dump_coefs = 1'b0;
  initial dump_coefs = $test$plusargs("coefs");

  always @(posedge clk) begin
    if (dump_coefs && rst_n && !flush && dut.u_lms.window_valid_q) begin
      $fwrite(out_fd, "K");
      for (int c = 0; c < NumCoefs; c++) begin
        $fwrite(out_fd, " %0d", sx(16'(dut.u_lms.coef_o[c]), CoefW));
      end
      $fwrite(out_fd, "\n");
    end
  end

  // Sequencing trace for debugging, +trace_from=CYCLE
  longint unsigned trace_from = 0;
  initial void'($value$plusargs("trace_from=%d", trace_from));

  always @(posedge clk) begin
    if (trace_from != 0 && cycle >= trace_from) begin
      $display(
          "%0d st %0d seg %0d rd %0d wr %0d end %0d nb %0d fill %0d keep %0d/%0d fe %0d tok %0d",
          cycle, dut.u_ctrl.state_q, dut.u_ctrl.seg_q, dut.u_ctrl.rd_pos_q, dut.u_ctrl.wr_count_i,
          dut.u_ctrl.end_valid_i, dut.u_ctrl.end_i.nbeats, dut.u_elastic_buf.fill,
          dut.u_ctrl.keep_valid_o, dut.u_ctrl.keep_ptr_o, fe_valid, dut.u_ctrl.tok_valid_o);
      $display(
          "    load %0d busy %0d spare v%0d p%0d seq %0d bank %0d cur %0d head v%0d seq %0d sec seq %0d req %0d gnt %0d",
          dut.u_ctrl.load_start_o, dut.u_ctrl.load_busy_i, dut.u_ctrl.spare_valid_q,
          dut.u_ctrl.spare_pend_q, dut.u_ctrl.spare_seq_q, dut.u_ctrl.spare_bank_q,
          dut.u_ctrl.cur_set_q, dut.u_ctrl.sec_valid_i, dut.u_ctrl.sec_i.seq, dut.u_ctrl.sec_seq_q,
          bank_req, bank_gnt);
    end
  end

  // Stimulus
  string stim_path;
  string out_path;
  string kind;
  int stim_fd;
  int code;
  int total_sectors;
  int sector_idx;
  int slot;
  int mode;
  int bank_init;
  int copy;
  int llr_shift;
  int sync_pattern;
  int lms_en;
  int flip;
  int bank_auto;
  int entry_seq;
  int entry_seg;
  int gap;
  int stall_clocks;
  int value;
  int flag[8];
  int sample[3*ColsPerBeat];
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;

  task automatic idle(int clocks);
    fe_valid = 1'b0;
    repeat (clocks) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=FILE +out=FILE");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    // Bank table, both copies
    code = $fscanf(stim_fd, "%s %d %d", kind, total_sectors, gnt_percent);
    if (code != 3 || kind != "N") begin
      $fatal(1, "bad stimulus header");
    end
    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < NumBanks * BankEntryWords; a++) begin
        code = $fscanf(stim_fd, "%h", value);
        bank_mem[c][a] = value;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    first_beat_cycle = 0;

    forever begin
      code = $fscanf(stim_fd, "%s", kind);
      if (code != 1 || kind == "E") begin
        break;
      end

      if (kind == "C") begin
        code = $fscanf(
            stim_fd,
            "%d %d %d %d %d %d %h %d %d %d",
            sector_idx,
            slot,
            mode,
            bank_init,
            copy,
            llr_shift,
            sync_pattern,
            lms_en,
            flip,
            bank_auto
        );
        fe_valid = 1'b0;
        while (done_count + done_offset + NumSlots <= sector_idx) begin
          @(negedge clk);
        end
        ctx[slot].desc.mode = mode_e'(mode);
        ctx[slot].desc.bank_init = BankW'(bank_init);
        ctx[slot].table_copy = 1'(copy);
        ctx[slot].det.llr_shift = LlrShiftW'(llr_shift);
        ctx[slot].det.lms_en = 1'b1;
        ctx[slot].fe.sync_pattern = SyncPatW'(sync_pattern);
        ctx[slot].desc.lms_en = 1'(lms_en);
        ctx[slot].desc.bank_auto = 1'(bank_auto);
        bank_flip[slot] = 1'(flip);
      end else if (kind == "B") begin
        code = $fscanf(
            stim_fd,
            "%d %d %d %d %d %d %d %d %d %d",
            gap,
            flag[0],
            flag[1],
            flag[2],
            flag[3],
            flag[4],
            flag[5],
            flag[6],
            flag[7],
            value
        );
        for (int s = 0; s < 3 * ColsPerBeat; s++) begin
          code = $fscanf(stim_fd, "%d", sample[s]);
        end
        if (gap > 0) begin
          idle(gap);
        end
        fe_beat.hist = flag[0][0];
        fe_beat.sos = flag[1][0];
        fe_beat.eos = flag[2][0];
        fe_beat.empty = flag[3][0];
        fe_beat.ncol = NcolW'(flag[4]);
        fe_beat.has_slot = flag[5][0];
        fe_beat.slot = SlotW'(flag[6]);
        fe_beat.tag = TagW'(flag[7]);
        fe_beat.status = StatusW'(value);
        for (int c = 0; c < ColsPerBeat; c++) begin
          fe_beat.col[c].lane0 = SampleW'(sample[3*c]);
          fe_beat.col[c].lane1 = SampleW'(sample[3*c+1]);
          fe_beat.col[c].erase = sample[3*c+2][0];
        end
        if (first_beat_cycle == 0) begin
          first_beat_cycle = cycle;
        end
        if (fe_beat.hist) begin
          in_beat = 0;
        end else if (!fe_beat.empty) begin
          arrival[int'(fe_beat.tag)][in_beat] = cycle;
          in_beat++;
        end
        fe_valid = 1'b1;
        @(negedge clk);
        last_beat_cycle = cycle;
      end else if (kind == "G") begin
        // The dispatch has no record place for a while and the beats go on
        code = $fscanf(stim_fd, "%d", stall_clocks);
        fork
          begin
            rec_room = 1'b0;
            repeat (stall_clocks) @(negedge clk);
            rec_room = 1'b1;
          end
        join_none
      end else if (kind == "A") begin
        code = $fscanf(stim_fd, "%d %d %d", entry_seq, entry_seg, bank_init);
        entry_q.push_back('{seq: SeqW'(entry_seq), seg: SegIdxW'(entry_seg),
                          bank: BankW'(bank_init)});
      end else if (kind == "W") begin
        code = $fscanf(stim_fd, "%d %d %d", sector_idx, copy, bank_init);
        fe_valid = 1'b0;
        while (done_count + done_offset < sector_idx) begin
          @(negedge clk);
        end
        for (int w = 0; w < BankEntryWords; w++) begin
          code = $fscanf(stim_fd, "%h", value);
          bank_mem[copy][bank_init*BankEntryWords+w] = value;
        end
      end else if (kind == "F" || kind == "R") begin
        code = $fscanf(stim_fd, "%d %d", gap, value);
        idle(gap);
        $fwrite(out_fd, "%s\n", kind);
        if (kind == "F") begin
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
        end else begin
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
        end
        done_offset = value - done_count;
      end else begin
        $fatal(1, "bad stimulus line %s", kind);
      end
    end
    fe_valid = 1'b0;

    // Drain
    for (int wait_clocks = 0; done_count + done_offset < total_sectors; wait_clocks++) begin
      if (wait_clocks > 20000) begin
        $fwrite(out_fd, "TIMEOUT\n");
        $fclose(out_fd);
        $fatal(1, "timeout: %0d of %0d sectors out", done_count + done_offset, total_sectors);
      end
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (unclaimed != 0) $fatal(1, "%0d record places claimed and never used", unclaimed);
    $fwrite(
        out_fd,
        "S input_clocks %0d output_clocks %0d output_beats %0d max_fill %0d bank_reads %0d max_latency %0d\n",
        last_beat_cycle - first_beat_cycle, cycle - first_beat_cycle, out_beats, max_fill,
        bank_reads, max_latency);
    $fclose(out_fd);
    $finish;
  end

  // Test-plan cover point: entries of a closed sector dropped
  `SRDC_COVER(CoverEqStaleEntry, dut.u_ctrl.stale, clk, rst_n)

endmodule
