// Testbench of srdc_sequencer and srdc_regs with stand-ins for the front end and output stage
module srdc_seqregs_tb;
  import srdc_pkg::*;
  import srdc_regs_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // Status bits and register values from the register specification
  localparam int SyncMiss = 8'h01;
  localparam int DescLate = 8'h02;
  localparam int Truncated = 8'h04;
  localparam int Flushed = 8'h20;
  localparam int NoSlot = 8'h40;
  localparam int Abandoned = 8'h80;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrIntStatus = 16'h0010;
  localparam logic [15:0] AddrIntEnable = 16'h0014;
  localparam logic [15:0] AddrCntOvf = 16'h0040;
  localparam logic [15:0] AddrCntOverrun = 16'h0044;
  localparam logic [15:0] AddrCntLost = 16'h0048;
  localparam logic [15:0] AddrCntEbLost = 16'h004C;
  localparam logic [15:0] AddrStat0 = 16'h0080;
  localparam logic [15:0] AddrStat6 = 16'h0098;
  localparam logic [15:0] AddrBank = 16'h1000;
  localparam logic [15:0] AddrThr = 16'h3000;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[] = '{
      '{16'h0014, 32'h0000_0000, 32'h0000_001F},
      '{16'h0100, 32'h0000_4086, 32'h00FF_FFFF},
      '{16'h0104, 32'h0010_0460, 32'h00FF_0FFF},
      '{16'h0108, 32'h0040_0000, 32'h00FF_FFFF},
      '{16'h010C, 32'h0000_7677, 32'h0000_FFFF},
      '{16'h0110, 32'h0100_0060, 32'hFFFF_FFFF},
      '{16'h0114, 32'hFFFF_A3C5, 32'hFFFF_FFFF},
      '{16'h0118, 32'h00B0_009C, 32'hFFFF_FFFF},
      '{16'h011C, 32'h0000_0002, 32'h0000_FF0F},
      '{16'h0120, 32'h0000_0A32, 32'h0000_FFFF},
      '{16'h0140, 32'h0000_0104, 32'h0000_0107}
  };

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cyc = 0;
  int errors = 0;

  always #1 clk = !clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT connections
  logic read_gate = 1'b0;
  logic desc_valid, desc_ready;
  desc_t desc;
  fe_cfg_t cfg_fe;
  det_cfg_t cfg_det;
  logic bank_active, swap_req, swap_take, copy_busy, dp_reset, flush_busy, flush_done;
  ctx_t [NumSlots-1:0] ctx;
  logic flush, flush_req, flush_ack;
  logic sector_done;
  sector_done_t sector_done_info;
  logic sec_start, sec_first, sec_has_slot, sec_ctx_valid, sec_abort, sec_end;
  logic pair_lost;
  logic [SlotW-1:0] sec_slot;
  logic [TagW-1:0] sec_tag;
  status_t sec_status;
  ctx_t sec_ctx;
  logic retire_valid, retire_ready;
  logic [TagW-1:0] retire_tag;
  status_t retire_status;
  logic erase_inc, slip, sync, sync_found, bin;
  logic [SlotW-1:0] erase_slot, slip_slot, sync_slot, bin_slot;
  logic [2:0] erase_cols;
  logic [BinW-1:0] bin_value;
  logic stat_push;
  stat_rec_t stat_rec;

  logic psel = 0, penable = 0, pwrite = 0;
  logic [15:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [ 3:0] pstrb = 0;
  logic [31:0] prdata;
  logic pready, pslverr, irq;
  logic [2:0] overflow_cols = 0;
  logic overrun = 0;
  logic eb_lost = 0;
  logic bank_req = 0, bank_copy = 0, thr_req = 0, thr_copy = 0;
  logic [8:0] bank_addr = 0;
  logic [5:0] thr_addr = 0;
  logic bank_gnt, thr_gnt;
  logic [31:0] bank_rdata, thr_rdata;

  srdc_sequencer u_sequencer (
      .clk_i(clk),
      .rst_ni(rst_n),
      .read_gate_i(read_gate),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i(desc),
      .cfg_fe_i(cfg_fe),
      .cfg_det_i(cfg_det),
      .bank_active_i(bank_active),
      .swap_req_i(swap_req),
      .swap_take_o(swap_take),
      .copy_busy_o(copy_busy),
      .dp_reset_i(dp_reset),
      .flush_busy_o(flush_busy),
      .flush_done_o(flush_done),
      .pair_lost_o(pair_lost),
      .ctx_o(ctx),
      .flush_o(flush),
      .flush_req_o(flush_req),
      .flush_ack_i(flush_ack),
      .sector_done_i(sector_done),
      .sector_done_info_i(sector_done_info),
      .sec_start_o(sec_start),
      .sec_first_o(sec_first),
      .sec_has_slot_o(sec_has_slot),
      .sec_slot_o(sec_slot),
      .sec_tag_o(sec_tag),
      .sec_status_o(sec_status),
      .sec_ctx_valid_o(sec_ctx_valid),
      .sec_ctx_o(sec_ctx),
      .sec_abort_o(sec_abort),
      .sec_end_i(sec_end),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready),
      .retire_tag_o(retire_tag),
      .retire_status_o(retire_status),
      .erase_inc_i(erase_inc),
      .erase_slot_i(erase_slot),
      .erase_cols_i(erase_cols),
      .slip_i(slip),
      .slip_slot_i(slip_slot),
      .sync_i(sync),
      .sync_found_i(sync_found),
      .sync_slot_i(sync_slot),
      .bin_i(bin),
      .bin_slot_i(bin_slot),
      .bin_value_i(bin_value),
      .stat_push_o(stat_push),
      .stat_rec_o(stat_rec)
  );

  srdc_regs u_regs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b010),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .cfg_fe_o(cfg_fe),
      .cfg_det_o(cfg_det),
      .bank_active_o(bank_active),
      .swap_req_o(swap_req),
      .swap_take_i(swap_take),
      .copy_busy_i(copy_busy),
      .dp_reset_o(dp_reset),
      .flush_busy_i(flush_busy),
      .flush_done_i(flush_done),
      .pair_lost_i(pair_lost),
      .stat_push_i(stat_push),
      .stat_rec_i(stat_rec),
      .overflow_cols_i(overflow_cols),
      .overrun_i(overrun),
      .obuf_overrun_i(1'b0),
      .eb_lost_i(eb_lost),
      .bank_req_i(bank_req),
      .bank_copy_i(bank_copy),
      .bank_addr_i(bank_addr),
      .bank_gnt_o(bank_gnt),
      .bank_rdata_o(bank_rdata),
      .thr_req_i(thr_req),
      .thr_copy_i(thr_copy),
      .thr_addr_i(thr_addr),
      .thr_gnt_o(thr_gnt),
      .thr_rdata_o(thr_rdata)
  );

  // Checks
  task automatic fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cyc, msg);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint want);
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Descriptor source: a queue presented on the valid-ready port
  desc_t desc_q[$];
  int unsigned accept_cyc[int];
  int accepted_tags[$];

  // The controller model keeps presenting across a hardware reset
  initial begin
    desc_valid = 1'b0;
    desc = '0;
  end

  always @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      accept_cyc[int'(desc.tag)] = cyc;
      accepted_tags.push_back(int'(desc.tag));
      void'(desc_q.pop_front());
    end
    desc_valid <= (desc_q.size() != 0);
    desc <= (desc_q.size() != 0) ? desc_q[0] : '0;
  end

  function automatic desc_t make_desc(int tag, int length, bit last);
    desc_t d;
    d = '0;
    d.tag = 16'(tag);
    d.mode = ModeDual;
    d.length = 16'(length);
    d.bank_init = 4'(tag);
    d.last = last;
    return d;
  endfunction

  task automatic push_desc(int tag, int length, bit last);
    desc_q.push_back(make_desc(tag, length, last));
  endtask

  // Front-end and output-stage stand-ins. A sector's extent is its descriptor length in clocks,
  // and every sector with a slot reports a fixed pattern of counter events derived from its tag.
  typedef struct {
    bit has_slot;
    int slot;
    int tag;
    int status;
    int columns;
    int unsigned ready;
  } packet_t;

  typedef struct {
    int erase;
    int slips;
    bit sync_valid;
    bit sync_found;
    bit bin_valid;
    int final_bin;
    int hist[16];
  } book_t;

  packet_t pkt_q[$];
  book_t book[int];
  int columns_of[int];
  int start_log[$];
  int start_slot[$];
  int flush_count = 0;
  int abort_count = 0;
  int retire_log[$];
  int out_latency = 8;
  bit out_hold = 0;
  bit retire_hold = 0;
  bit out_open_head = 0;
  bit out_open_media = 0;
  int ack_delay = 3;
  int close_gap = 0;
  int late_reports = 0;

  bit fe_in, fe_ctx_ok, fe_has_slot;
  int fe_slot, fe_tag, fe_status, fe_ext, fe_step;
  int unsigned fe_start;
  int flush_wait;
  bit flush_closed;
  bit fe_closed;

  assign retire_ready = (!fe_in || !fe_ctx_ok) && !retire_hold;

  function automatic book_t empty_book();
    book_t b;
    b.erase = 0;
    b.slips = 0;
    b.sync_valid = 0;
    b.sync_found = 0;
    b.bin_valid = 0;
    b.final_bin = 0;
    foreach (b.hist[i]) b.hist[i] = 0;
    return b;
  endfunction

  function automatic void push_packet(bit has_slot, int slot, int tag, int status, int columns);
    packet_t p;
    p.has_slot = has_slot;
    p.slot = slot;
    p.tag = tag;
    p.status = status;
    p.columns = columns;
    p.ready = cyc + out_latency;
    pkt_q.push_back(p);
    columns_of[tag] = columns;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_in <= 0;
      fe_ctx_ok <= 0;
      sec_end <= 0;
      erase_inc <= 0;
      slip <= 0;
      sync <= 0;
      bin <= 0;
      erase_slot <= 0;
      slip_slot <= 0;
      sync_slot <= 0;
      bin_slot <= 0;
      erase_cols <= 0;
      sync_found <= 0;
      bin_value <= 0;
      sector_done <= 0;
      sector_done_info <= '0;
      flush_ack <= 0;
      flush_wait <= 0;
      flush_closed <= 0;
      fe_closed <= 0;
      pkt_q.delete();
    end else begin
      sec_end <= 0;
      erase_inc <= 0;
      slip <= 0;
      sync <= 0;
      bin <= 0;
      sector_done <= 0;
      flush_ack <= 0;

      if (sec_abort) abort_count <= abort_count + 1;
      if (sec_abort && !fe_in) fail("abort without a sector");
      if (flush) begin
        flush_count <= flush_count + 1;
        fe_in <= 0;
        fe_ctx_ok <= 0;
        pkt_q.delete();
        flush_wait   <= 0;
        flush_closed <= 0;
        fe_closed    <= 0;
      end else begin
        // Front end
        if (retire_valid && retire_ready) begin
          push_packet(0, 0, int'(retire_tag), int'(retire_status), 0);
          book[int'(retire_tag)] = empty_book();
          retire_log.push_back((int'(retire_status) << 16) | int'(retire_tag));
        end

        if (sec_start) begin
          start_log.push_back(int'(cyc));
          start_slot.push_back(sec_has_slot ? int'(sec_slot) : -1);
          fe_in <= 1;
          fe_start <= cyc;
          fe_has_slot <= sec_has_slot;
          fe_slot <= int'(sec_slot);
          fe_status <= int'(sec_status);
          fe_ctx_ok <= sec_ctx_valid;
          fe_closed <= 0;
          fe_step <= 0;
          if (sec_ctx_valid) begin
            fe_tag <= int'(sec_tag);
            fe_ext <= int'(sec_ctx.desc.length);
            book[int'(sec_tag)] = empty_book();
          end
        end else if (fe_in && sec_abort) begin
          fe_in <= 0;
          if (fe_ctx_ok) begin
            push_packet(fe_has_slot, fe_slot, fe_tag, fe_status | Truncated, int'(cyc - fe_start));
          end
        end else if (fe_in && !fe_ctx_ok && sec_ctx_valid) begin
          fe_ctx_ok <= 1;
          fe_tag <= int'(sec_tag);
          fe_ext <= int'(sec_ctx.desc.length);
          book[int'(sec_tag)] = empty_book();
        end else if (fe_in && fe_ctx_ok) begin
          if (sec_end) begin
            fe_in <= 0;
            if (!fe_closed) push_packet(fe_has_slot, fe_slot, fe_tag, fe_status, fe_ext);
          end else if (fe_closed) begin
            // The reset closed this sector's packet, and its reports go on until flush_o
            late_reports <= late_reports + 1;
            erase_inc <= 1;
            erase_slot <= 3'(fe_slot);
            erase_cols <= 3'd4;
            slip <= 1;
            slip_slot <= 3'(fe_slot);
            sync <= 1;
            sync_slot <= 3'(fe_slot);
            sync_found <= 1;
            bin <= 1;
            bin_slot <= 3'(fe_slot);
            bin_value <= 4'd15;
          end else begin
            if (cyc + 2 >= fe_start + fe_ext) sec_end <= 1;
            if (fe_has_slot) begin
              fe_step <= fe_step + 1;
              if (fe_step + 1 == 1) begin
                sync <= 1;
                sync_slot <= 3'(fe_slot);
                sync_found <= !fe_tag[0];
                book[fe_tag].sync_valid = 1;
                book[fe_tag].sync_found = !fe_tag[0];
              end else if (fe_step + 1 >= 2 && fe_step + 1 <= 4) begin
                erase_inc  <= 1;
                erase_slot <= 3'(fe_slot);
                erase_cols <= 3'(fe_tag % 5);
                book[fe_tag].erase += fe_tag % 5;
              end else if (fe_step + 1 >= 5 && fe_step + 1 < 5 + fe_tag % 3) begin
                slip <= 1;
                slip_slot <= 3'(fe_slot);
                book[fe_tag].slips += 1;
              end else if (fe_step + 1 >= 8 && fe_step + 1 < 8 + fe_tag % 4 + 1) begin
                bin <= 1;
                bin_slot <= 3'(fe_slot);
                bin_value <= 4'((fe_tag + fe_step + 1) % 16);
                book[fe_tag].bin_valid = 1;
                book[fe_tag].final_bin = (fe_tag + fe_step + 1) % 16;
                book[fe_tag].hist[(fe_tag+fe_step+1)%16] += 1;
              end
            end
          end
        end

        // Output stage
        if (flush_req) begin
          if (flush_ack) begin
            // Acknowledged: the output stage stays quiet until flush_o
          end else if (flush_wait < ack_delay) begin
            flush_wait <= flush_wait + 1;
          end else if (out_open_head && !flush_closed && pkt_q.size() != 0) begin
            sector_done <= 1;
            sector_done_info <= '{
                has_slot: pkt_q[0].has_slot,
                slot: 3'(pkt_q[0].slot),
                tag: 16'(pkt_q[0].tag),
                status: 8'(pkt_q[0].status | Truncated),
                columns: 16'(pkt_q[0].columns)
            };
            columns_of[pkt_q[0].tag] = pkt_q[0].columns;
            void'(pkt_q.pop_front());
            flush_closed <= 1;
          end else if (out_open_media && !flush_closed && fe_in && fe_ctx_ok && fe_has_slot) begin
            // The open packet is the sector still on the media
            sector_done <= 1;
            sector_done_info <= '{
                has_slot: 1'b1,
                slot: 3'(fe_slot),
                tag: 16'(fe_tag),
                status: 8'(fe_status | Truncated),
                columns: 16'(cyc - fe_start)
            };
            columns_of[fe_tag] = int'(cyc - fe_start);
            flush_closed <= 1;
            fe_closed <= 1;
            flush_wait <= flush_wait - close_gap;
          end else begin
            flush_ack <= 1;
          end
        end else if (!out_hold && pkt_q.size() != 0 && pkt_q[0].ready <= cyc + 1) begin
          sector_done <= 1;
          sector_done_info <= '{
              has_slot: pkt_q[0].has_slot,
              slot: 3'(pkt_q[0].slot),
              tag: 16'(pkt_q[0].tag),
              status: 8'(pkt_q[0].status),
              columns: 16'(pkt_q[0].columns)
          };
          void'(pkt_q.pop_front());
        end
      end
    end
  end

  // Event trace for debugging, +trace
  bit trace = 0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (desc_valid && desc_ready) $display("[%0d] desc %0d last %0d", cyc, desc.tag, desc.last);
      if (sec_start)
        $display(
            "[%0d] start slot %0d has %0d ctx %0d tag %0d",
            cyc,
            sec_slot,
            sec_has_slot,
            sec_ctx_valid,
            sec_tag
        );
      if (sec_abort) $display("[%0d] abort", cyc);
      if (sec_end) $display("[%0d] end", cyc);
      if (read_gate != u_sequencer.gate_q) $display("[%0d] gate %0d", cyc, read_gate);
      if (retire_valid && retire_ready)
        $display("[%0d] retire %0d status %02h", cyc, retire_tag, retire_status);
      if (sector_done)
        $display("[%0d] done %0d status %02h", cyc, sector_done_info.tag, sector_done_info.status);
      if (stat_push) $display("[%0d] record %0d status %02h", cyc, stat_rec.tag, stat_rec.status);
      if (flush) $display("[%0d] flush", cyc);
      if (flush_ack) $display("[%0d] flush ack", cyc);
      if (dp_reset) $display("[%0d] dp reset", cyc);
      if (u_sequencer.pair_late) $display("[%0d] pair late %0d", cyc, u_sequencer.queue_head.tag);
    end
  end

  // Acknowledge only while a flush is requested
  always @(posedge clk) begin
    if (rst_n && flush_ack && !flush_req) fail("flush_ack_i without flush_req_o");
  end

  // Clock of the last acknowledge, and records pushed since reset
  int unsigned ack_cyc;
  int stat_pushes = 0;
  int pushed_tag[$];
  int pushed_status[$];

  always @(posedge clk) begin
    if (rst_n && flush_ack) ack_cyc = cyc;
    if (rst_n && stat_push) begin
      stat_pushes++;
      pushed_tag.push_back(int'(stat_rec.tag));
      pushed_status.push_back(int'(stat_rec.status));
    end
  end

  // Context seen by the datapath matches the current sector
  always @(posedge clk) begin
    if (rst_n && sec_ctx_valid && sec_has_slot) begin
      if (ctx[sec_slot].desc !== sec_ctx.desc)
        fail("ctx_o of the current slot differs from sec_ctx_o");
      if (sec_ctx.desc.tag !== sec_tag) fail("sec_tag_o differs from the context tag");
    end
  end

  // APB master. Called at a negedge, which starts the setup phase, and returns at a negedge.
  int last_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1;
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, 4'hF, rdata, err);
    if (err !== want_err)
      fail($sformatf("write 0x%04h: pslverr %0d, expected %0d", addr, err, want_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit want_err = 0);
    bit err;
    apb(0, addr, 32'h0, 4'h0, data, err);
    if (err !== want_err)
      fail($sformatf("read 0x%04h: pslverr %0d, expected %0d", addr, err, want_err));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] want,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf(
           "read 0x%04h: got 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, want, mask));
  endtask

  // Status records, read as software would
  typedef struct {
    int tag;
    int status;
  } exp_rec_t;

  // STAT6 pops whatever is at the head, so it is read only after STAT0 showed a record
  task automatic read_record(output bit valid, output logic [31:0] w[7]);
    rd(AddrStat0, w[0]);
    valid = w[0][31];
    if (!valid) return;
    for (int i = 1; i < 7; i++) rd(AddrStat0 + 16'(4 * i), w[i]);
  endtask

  task automatic check_records(input exp_rec_t want[$], input string name);
    logic [31:0] w[7];
    bit valid;
    foreach (want[n]) begin
      read_record(valid, w);
      if (!valid) begin
        fail($sformatf("%s: record %0d (tag %0d) missing", name, n, want[n].tag));
        return;
      end
      expect_eq($sformatf("%s rec %0d tag", name, n), w[0][15:0], want[n].tag);
      expect_eq($sformatf("%s rec %0d status", name, n), w[0][23:16], want[n].status);
      if ((want[n].status & (Flushed | NoSlot | DescLate | Abandoned)) != 0) begin
        expect_eq($sformatf("%s rec %0d w0 counters", name, n), w[0][25:24], 0);
        if (want[n].status & Flushed) expect_eq($sformatf("%s rec %0d columns", name, n), w[1], 0);
        else expect_eq($sformatf("%s rec %0d erase", name, n), w[1][31:16], 0);
        for (int i = 2; i < 7; i++) expect_eq($sformatf("%s rec %0d w%0d", name, n, i), w[i], 0);
      end else if (book.exists(want[n].tag)) begin
        book_t b = book[want[n].tag];
        expect_eq($sformatf("%s rec %0d sync", name, n), w[0][25:24], {b.sync_valid, b.sync_found});
        expect_eq($sformatf("%s rec %0d columns", name, n), w[1][15:0], columns_of[want[n].tag]);
        expect_eq($sformatf("%s rec %0d erase", name, n), w[1][31:16], b.erase);
        expect_eq($sformatf("%s rec %0d slips", name, n), w[2][15:0], b.slips);
        expect_eq($sformatf("%s rec %0d bin", name, n), w[2][20:16], {b.bin_valid, 4'(b.final_bin)
                  });
        for (int i = 0; i < 16; i++)
        expect_eq($sformatf("%s rec %0d hist %0d", name, n, i), w[3+i/4][8*(i%4)+:8], b.hist[i]);
      end else begin
        fail($sformatf("%s: no stimulus book for tag %0d", name, want[n].tag));
      end
    end
    rd(AddrStat0, w[0]);
    if (w[0][31])
      fail($sformatf(
           "%s: unexpected extra record tag %0d status 0x%02h", name, w[0][15:0], w[0][23:16]));
  endtask

  function automatic exp_rec_t rec(int tag, int status = 0);
    return '{tag, status};
  endfunction

  task automatic wait_cycles_until(input int limit, ref logic sig, input string what);
    int n = 0;
    while (sig !== 1'b1) begin
      tick();
      n++;
      if (n > limit) begin
        fail($sformatf("timeout waiting for %s", what));
        return;
      end
    end
  endtask

  task automatic wait_idle(input int limit = 4000);
    int n = 0;
    while (pkt_q.size() != 0 || fe_in || desc_q.size() != 0 || sector_done || stat_push) begin
      tick();
      n++;
      if (n > limit) begin
        fail("timeout waiting for traffic to drain");
        return;
      end
    end
    tick(4);
  endtask

  task automatic hw_reset();
    tick();
    rst_n = 0;
    read_gate = 0;
    desc_q.delete();
    out_hold = 0;
    retire_hold = 0;
    out_open_head = 0;
    out_open_media = 0;
    out_latency = 8;
    ack_delay = 3;
    close_gap = 0;
    bank_req = 0;
    thr_req = 0;
    overflow_cols = 0;
    overrun = 0;
    tick(3);
    rst_n = 1;
    start_log.delete();
    start_slot.delete();
    retire_log.delete();
  endtask

  `include "srdc_seqregs_tests.svh"

  initial begin
    string only;
    int unsigned seed;
    if (!$value$plusargs("test=%s", only)) only = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 20261220;
    void'($urandom(seed));
    tick(2);
    rst_n = 1;
    run_all(only);
    if (errors == 0) begin
      $display("seqregs: all tests passed");
      $finish;
    end else begin
      $fatal(1, "seqregs: %0d errors", errors);
    end
  end

  initial begin
    #4000000;
    $fatal(1, "seqregs: watchdog expired");
  end

endmodule
