// Testbench of the reassembly and output FIFO with stand-in engine output buffers
module srdc_reasm_tb;
  import srdc_pkg::*;

  localparam int unsigned Areas = 16;
  localparam int unsigned WordsPerBlock = BlockLen / ColsPerBeat;
  localparam int unsigned RecDepth = 16;
  localparam int unsigned Watchdog = 200000;
  localparam longint unsigned CycleBase = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  // Test knobs
  int unsigned seed = 1;
  int unsigned num_sectors = 40;
  int unsigned max_len = 3000;
  int unsigned ready_pct = 90;
  int unsigned stall_pct = 0;
  int unsigned stall_max = 0;
  int unsigned empty_pct = 15;
  int unsigned conv_pct = 30;
  int unsigned block_min = 40;
  int unsigned block_max = 80;
  int unsigned rec_gap_max = 200;
  int unsigned flush_after = 0;
  int unsigned reset_after = 0;
  int unsigned flush_on_first = 0;
  int unsigned flush_mid_packet = 0;
  int unsigned flush_on_overflow = 0;
  string out_dir = ".";

  // DUT signals
  logic flush;
  logic rec_push, rec_full, rec_empty, rec_pop;
  dispatch_t rec_in, rec_head;

  logic [NumEngines-1:0] ob_blk_done, ob_blk_seg_last, ob_re, ob_blk_read;
  logic [NumEngines-1:0][6:0] ob_blk_ncol;
  logic [NumEngines-1:0][7:0] ob_raddr;
  logic [NumEngines-1:0][AxisDataW-1:0] ob_rdata;

  logic push, push_last, push_has_slot, close_ready;
  logic [AxisDataW-1:0] push_data;
  logic [AxisKeepW-1:0] push_keep;
  logic [TagW-1:0] push_tag;
  status_t push_status;
  logic [SlotW-1:0] push_slot;

  logic tvalid, tready, tlast;
  logic [AxisDataW-1:0] tdata;
  logic [AxisKeepW-1:0] tkeep;
  logic [AxisUserW-1:0] tuser;
  logic sector_done;
  sector_done_t sector_done_info;
  logic [2:0] overflow_cols;
  logic flush_req, flush_ack;

  srdc_fifo #(
      .T    (dispatch_t),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(flush),
      .push_i (rec_push),
      .data_i (rec_in),
      .full_o (rec_full),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .count_o()
  );

  srdc_reassembly u_reassembly (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .rec_valid_i      (!rec_empty),
      .rec_i            (rec_head),
      .rec_pop_o        (rec_pop),
      .ob_blk_done_i    (ob_blk_done),
      .ob_blk_ncol_i    (ob_blk_ncol),
      .ob_blk_seg_last_i(ob_blk_seg_last),
      .ob_re_o          (ob_re),
      .ob_raddr_o       (ob_raddr),
      .ob_rdata_i       (ob_rdata),
      .ob_blk_read_o    (ob_blk_read),
      .push_o           (push),
      .push_data_o      (push_data),
      .push_keep_o      (push_keep),
      .push_last_o      (push_last),
      .push_tag_o       (push_tag),
      .push_status_o    (push_status),
      .push_has_slot_o  (push_has_slot),
      .push_slot_o      (push_slot),
      .close_ready_i    (close_ready)
  );

  srdc_out_fifo u_out_fifo (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .push_i            (push),
      .push_data_i       (push_data),
      .push_keep_i       (push_keep),
      .push_last_i       (push_last),
      .push_tag_i        (push_tag),
      .push_status_i     (push_status),
      .push_has_slot_i   (push_has_slot),
      .push_slot_i       (push_slot),
      .close_ready_o     (close_ready),
      .raise_i           (rec_push && !rec_in.empty && rec_in.has_slot),
      .raise_slot_i      (rec_in.slot),
      .raise_status_i    (rec_in.status),
      .m_axis_tvalid_o   (tvalid),
      .m_axis_tready_i   (tready),
      .m_axis_tdata_o    (tdata),
      .m_axis_tkeep_o    (tkeep),
      .m_axis_tlast_o    (tlast),
      .m_axis_tuser_o    (tuser),
      .sector_done_o     (sector_done),
      .sector_done_info_o(sector_done_info),
      .overflow_cols_o   (overflow_cols),
      .flush_req_i       (flush_req),
      .flush_ack_o       (flush_ack)
  );

  // Sectors under test
  typedef struct {
    int unsigned tag;
    int unsigned len;
    bit conv;
    bit has_slot;
    int unsigned slot;
    status_t status;
    byte unsigned data[];
  } sector_t;

  typedef struct {
    int unsigned sector;
    int unsigned first_col;
    int unsigned body_len;
  } job_t;

  sector_t sectors[$];
  job_t jobs[NumEngines][$];
  int unsigned engine_cols[NumEngines];
  logic [AxisDataW-1:0] ob_mem[NumEngines][Areas*WordsPerBlock];
  int unsigned blocks_written[NumEngines];
  int unsigned blocks_read[NumEngines];
  int unsigned area_next[NumEngines];
  int unsigned slots_opened;
  int unsigned slots_done = 0;
  int unsigned epoch;
  bit no_gap_once = 1'b0;
  bit packet_open = 1'b0;
  int unsigned tlast_seen = 0;
  int unsigned last_progress = 0;
  int unsigned cycle = 0;
  longint unsigned cycle_limit;
  longint unsigned overflow_total = 0;
  bit stimulus_done;
  int fd_out, fd_done, fd_sec;

  // Stand-in output buffers, read one clock after the request
  always_ff @(posedge clk) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (ob_re[e]) begin
        ob_rdata[e] <= ob_mem[e][ob_raddr[e]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (rst_n && ob_blk_read[e]) begin
        blocks_read[e]++;
      end
    end
  end

  // Stand-in engines: decode each job block by block, honouring free output areas
  task automatic engine_run(int e);
    forever begin
      job_t job;
      int unsigned done_cols;
      int unsigned my_epoch;
      while (jobs[e].size() == 0) @(negedge clk);
      job = jobs[e][0];
      my_epoch = epoch;
      done_cols = 0;
      while (done_cols < job.body_len && my_epoch == epoch) begin
        int unsigned ncol;
        int unsigned delay;
        logic [AxisDataW-1:0] word;
        ncol  = (job.body_len - done_cols > BlockLen) ? BlockLen : job.body_len - done_cols;
        delay = block_min + $urandom_range(block_max - block_min);
        repeat (delay) @(negedge clk);
        while (blocks_written[e] - blocks_read[e] >= Areas && my_epoch == epoch) @(negedge clk);
        if (my_epoch != epoch) break;
        for (int w = 0; w < WordsPerBlock; w++) begin
          word = '0;
          for (int i = 0; i < ColsPerBeat; i++) begin
            int unsigned col;
            col = w * ColsPerBeat + i;
            if (col < ncol) begin
              word[16*i+:8]   = sectors[job.sector].data[2*(job.first_col+done_cols+col)];
              word[16*i+8+:8] = sectors[job.sector].data[2*(job.first_col+done_cols+col)+1];
            end else begin
              // Filler beyond the block must never reach the port
              word[16*i+:16] = 16'hdead;
            end
          end
          ob_mem[e][area_next[e]*WordsPerBlock+w] = word;
        end
        ob_blk_done[e] = 1'b1;
        ob_blk_ncol[e] = 7'(ncol);
        ob_blk_seg_last[e] = (done_cols + ncol == job.body_len);
        @(negedge clk);
        ob_blk_done[e] = 1'b0;
        area_next[e]   = (area_next[e] + 1) % Areas;
        blocks_written[e]++;
        done_cols += ncol;
      end
      if (my_epoch == epoch) begin
        void'(jobs[e].pop_front());
        engine_cols[e] -= job.body_len;
      end
    end
  endtask

  task automatic push_record(dispatch_t rec);
    while (rec_full) @(negedge clk);
    rec_in   = rec;
    rec_push = 1'b1;
    @(negedge clk);
    rec_push = 1'b0;
  endtask

  function automatic int unsigned least_loaded();
    int unsigned best;
    best = 0;
    for (int e = 1; e < NumEngines; e++) begin
      if (engine_cols[e] < engine_cols[best]) best = e;
    end
    return best;
  endfunction

  // Records in sector order, one per segment and one per empty sector
  task automatic make_sector(int unsigned index);
    sector_t sector;
    bit empty;
    empty = $urandom_range(99) < empty_pct;
    sector.tag = (index * 7919 + seed) & 16'hffff;
    sector.conv = $urandom_range(99) < conv_pct;
    sector.len = empty ? 0 : 1 + $urandom_range(max_len - 1);
    sector.has_slot = !empty || $urandom_range(1);
    sector.slot = index % NumSlots;
    sector.status = '0;
    if (empty) sector.status[$urandom_range(1)?StSyncMiss : StNoSlot] = 1'b1;
    else if ($urandom_range(9) == 0) sector.status[StTruncated] = 1'b1;
    sector.data = new[2 * sector.len];
    for (int c = 0; c < sector.len; c++) begin
      sector.data[2*c]   = 8'($urandom);
      sector.data[2*c+1] = sector.conv ? 8'h00 : 8'($urandom);
    end

    if (sector.has_slot) begin
      while (slots_opened - slots_done >= NumSlots) @(negedge clk);
      slots_opened++;
    end
    sectors.push_back(sector);

    if (empty) begin
      dispatch_t rec;
      rec = '0;
      rec.empty = 1'b1;
      rec.has_slot = sector.has_slot;
      rec.slot = SlotW'(sector.slot);
      rec.tag = TagW'(sector.tag);
      rec.status = sector.status;
      rec.last = 1'b1;
      push_record(rec);
    end else begin
      int unsigned segments;
      segments = (sector.len + SegBody - 1) / SegBody;
      for (int s = 0; s < segments; s++) begin
        dispatch_t rec;
        job_t job;
        int unsigned e;
        if (!no_gap_once) repeat ($urandom_range(rec_gap_max)) @(negedge clk);
        no_gap_once = 1'b0;
        e = least_loaded();
        rec = '0;
        rec.engine = EngineW'(e);
        rec.has_slot = sector.has_slot;
        rec.slot = SlotW'(sector.slot);
        rec.tag = TagW'(sector.tag);
        rec.first = (s == 0);
        rec.last = (s == segments - 1);
        rec.conv = sector.conv;
        rec.body_len = BodyLenW'(rec.last ? sector.len - s * SegBody : SegBody);
        // An overrun on an early segment must reach the sector's closing beat
        if (!rec.last && $urandom_range(7) == 0) rec.status[StOverrun] = 1'b1;
        if (rec.last) rec.status |= sector.status;
        sectors[$].status |= rec.status;
        job.sector = sectors.size() - 1;
        job.first_col = s * SegBody;
        job.body_len = rec.body_len;
        jobs[e].push_back(job);
        engine_cols[e] += job.body_len;
        push_record(rec);
      end
    end
  endtask

  // Sink with random ready and long stalls
  int unsigned stall_left = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else if (stall_left != 0) begin
      stall_left <= stall_left - 1;
      tready <= 1'b0;
    end else if (stall_pct != 0 && $urandom_range(999) < stall_pct) begin
      stall_left <= $urandom_range(stall_max);
      tready <= 1'b0;
    end else begin
      tready <= $urandom_range(99) < ready_pct;
    end
  end

  // Port monitor
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && tvalid) $fatal(1, "TVALID high in reset");
    if (rst_n && !flush) begin
      overflow_total <= overflow_total + overflow_cols;
      if (tvalid && tready) begin
        $fwrite(fd_out, "%016x %02x %0d %06x\n", tdata, tkeep, tlast, tuser);
        last_progress <= cycle;
        packet_open   <= !tlast;
        if (tlast) begin
          tlast_seen <= tlast_seen + 1;
          if (tlast_seen >= sectors.size())
            $fatal(1, "TLAST beat %0d with only %0d sectors sent", tlast_seen + 1, sectors.size());
        end
      end
      if (sector_done) begin
        $fwrite(fd_done, "%0d %0d %0d %04x %02x %0d\n", cycle, sector_done_info.has_slot,
                sector_done_info.slot, sector_done_info.tag, sector_done_info.status,
                sector_done_info.columns);
        if (sector_done_info.has_slot) slots_done <= slots_done + 1;
      end
    end
  end

  // Datapath reset handshake
  bit acked = 1'b0;

  always_ff @(posedge clk) begin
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

  // Datapath reset in mid-traffic
  task automatic datapath_reset();
    @(negedge clk);
    // Optionally catch the first beat of a packet waiting at the port
    if (flush_on_first != 0) begin
      while (!(tvalid && !packet_open)) @(negedge clk);
    end
    if (flush_mid_packet != 0) begin
      while (!packet_open) @(negedge clk);
    end
    if (flush_on_overflow != 0) begin
      while (!(packet_open && u_out_fifo.dropping_q)) @(negedge clk);
    end
    flush_req = 1'b1;
    while (!flush_ack) @(negedge clk);

    // Like the sequencer, hold the request through the acknowledge clock and flush in the next
    @(negedge clk);
    $fwrite(fd_sec, "flush\n");
    flush_req = 1'b0;
    flush = 1'b1;
    epoch++;
    for (int e = 0; e < NumEngines; e++) begin
      jobs[e].delete();
      engine_cols[e] = 0;
      area_next[e]   = 0;
    end
    @(negedge clk);
    flush = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      blocks_written[e] = blocks_read[e];
    end
    slots_opened = slots_done;
    repeat (2) @(negedge clk);
  endtask

  // Hardware reset in mid-traffic, with a record pushed in the first clock after it
  task automatic hardware_reset();
    @(negedge clk);
    rst_n = 1'b0;
    $fwrite(fd_sec, "reset\n");
    $fwrite(fd_out, "reset\n");
    epoch++;
    ob_blk_done = '0;
    rec_push = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      jobs[e].delete();
      engine_cols[e] = 0;
      area_next[e]   = 0;
    end
    repeat (3) @(negedge clk);
    for (int e = 0; e < NumEngines; e++) begin
      blocks_written[e] = blocks_read[e];
    end
    slots_opened = slots_done;
    no_gap_once = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic dump_sector(int unsigned index);
    $fwrite(fd_sec, "sector %0d %0d %0d %0d %0d %02x ", sectors[index].tag, sectors[index].len,
            sectors[index].conv, sectors[index].has_slot, sectors[index].slot,
            sectors[index].status);
    for (int c = 0; c < 2 * sectors[index].len; c++) begin
      $fwrite(fd_sec, "%02x", sectors[index].data[c]);
    end
    $fwrite(fd_sec, "\n");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sectors=%d", num_sectors));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("empty_pct=%d", empty_pct));
    void'($value$plusargs("conv_pct=%d", conv_pct));
    void'($value$plusargs("block_min=%d", block_min));
    void'($value$plusargs("block_max=%d", block_max));
    void'($value$plusargs("rec_gap_max=%d", rec_gap_max));
    void'($value$plusargs("flush_after=%d", flush_after));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($value$plusargs("flush_on_first=%d", flush_on_first));
    void'($value$plusargs("flush_mid_packet=%d", flush_mid_packet));
    void'($value$plusargs("flush_on_overflow=%d", flush_on_overflow));
    void'($value$plusargs("out=%s", out_dir));
    void'($urandom(seed));

    // Cycle budget for the whole run
    begin
      longint unsigned per_sector;
      longint unsigned stall_factor;
      per_sector = longint'(max_len / BlockLen + 1) * block_max +
          longint'(max_len / ColsPerBeat + 1) * 100 / (ready_pct == 0 ? 1 : ready_pct) +
          longint'(max_len / SegBody + 1) * rec_gap_max + 1000;
      stall_factor = 1 + longint'(stall_pct) * stall_max / 2000;
      cycle_limit = stall_factor * (CycleBase + longint'(num_sectors) * per_sector);
    end

    fd_out  = $fopen({out_dir, "/out.txt"}, "w");
    fd_done = $fopen({out_dir, "/done.txt"}, "w");
    fd_sec  = $fopen({out_dir, "/sectors.txt"}, "w");
    if (fd_out == 0 || fd_done == 0 || fd_sec == 0) $fatal(1, "cannot open output files");

    flush = 1'b0;
    flush_req = 1'b0;
    rec_push = 1'b0;
    rec_in = '0;
    ob_blk_done = '0;
    ob_blk_ncol = '0;
    ob_blk_seg_last = '0;
    stimulus_done = 1'b0;
    slots_opened = 0;
    epoch = 0;
    for (int e = 0; e < NumEngines; e++) begin
      engine_cols[e] = 0;
      blocks_written[e] = 0;
      blocks_read[e] = 0;
      area_next[e] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int e = 0; e < NumEngines; e++) begin
      fork
        automatic int engine = e;
        engine_run(engine);
      join_none
    end

    for (int n = 0; n < num_sectors; n++) begin
      if (flush_after != 0 && n == flush_after) begin
        repeat ($urandom_range(400)) @(negedge clk);
        datapath_reset();
      end
      if (reset_after != 0 && n == reset_after) begin
        repeat ($urandom_range(400)) @(negedge clk);
        hardware_reset();
      end
      make_sector(n);
      dump_sector(n);
    end
    stimulus_done = 1'b1;
  end

  // End of test and watchdog
  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (stimulus_done && rec_empty && !tvalid && u_out_fifo.count_q == 0 &&
          !u_reassembly.beat_valid_q) begin
        repeat (20) @(negedge clk);
        if (!tvalid) begin
          $fwrite(fd_done, "overflow_cols %0d\n", overflow_total);
          $fclose(fd_out);
          $fclose(fd_done);
          $fclose(fd_sec);
          $display(
              "srdc_reasm_tb: %0d sectors, %0d TLAST beats, %0d columns dropped, %0d of %0d clocks",
              sectors.size(), tlast_seen, overflow_total, cycle, cycle_limit);
          $finish;
        end
      end
      if (cycle - last_progress > Watchdog) begin
        $display("rec_empty %0d head engine %0d empty %0d jobs %0d %0d %0d %0d", rec_empty,
                 rec_head.engine, rec_head.empty, jobs[0].size(), jobs[1].size(), jobs[2].size(),
                 jobs[3].size());
        $fatal(1, "no output for %0d clocks", Watchdog);
      end
      if (cycle > cycle_limit) $fatal(1, "run still going after %0d clocks", cycle_limit);
    end
  end

endmodule
