// Directed and random tests, included in srdc_seqregs_tb

// Register reset values, access types, refused accesses
task automatic test_regs();
  logic [31:0] d;
  bit err;
  logic [15:0] unmapped[] = '{
      16'h0018,
      16'h003C,
      16'h0050,
      16'h007C,
      16'h009C,
      16'h00FC,
      16'h0124,
      16'h013C,
      16'h0144,
      16'h0800,
      16'h0FFC,
      16'h1800,
      16'h2000,
      16'h2FFC,
      16'h30DC,
      16'h30FC,
      16'h3100,
      16'h4000,
      16'hFFFC
  };

  // First transfer in the first clock after reset, with no wait state
  rd_expect(AddrId, 32'h5352_4443);
  expect_eq("ID wait states", last_waits, 0);
  rd_expect(AddrVersion, 32'h0001_0000);
  rd_expect(AddrCtrl, 0);
  rd_expect(AddrStatus, 0);
  rd_expect(AddrIntStatus, 0);
  rd_expect(AddrCntOvf, 0);
  rd_expect(AddrCntOverrun, 0);
  rd_expect(AddrCntLost, 0);
  rd_expect(AddrCntEbLost, 0);
  for (int i = 0; i < 7; i++) rd_expect(AddrStat0 + 16'(4 * i), 0);
  foreach (rw_regs[i]) rd_expect(rw_regs[i].addr, rw_regs[i].reset);

  // Read-write fields and reserved bits
  foreach (rw_regs[i]) begin
    wr(rw_regs[i].addr, 32'hFFFF_FFFF);
    expect_eq("write wait states", last_waits, 0);
    rd_expect(rw_regs[i].addr, rw_regs[i].mask);
    wr(rw_regs[i].addr, 32'h0);
    rd_expect(rw_regs[i].addr, 32'h0);
    wr(rw_regs[i].addr, 32'h5A5A_A5A5);
    rd_expect(rw_regs[i].addr, 32'h5A5A_A5A5 & rw_regs[i].mask);
    wr(rw_regs[i].addr, rw_regs[i].reset);
  end

  // The configuration outputs follow the registers
  wr(16'h0108, 32'h00AB_CDEF);
  wr(16'h0140, 32'h5);
  wr(16'h0114, 32'h0F0F_1234);
  expect_eq("cfg nco_step", cfg_fe.nco_step, 24'hABCDEF);
  expect_eq("cfg llr_shift", cfg_det.llr_shift, 5);
  expect_eq("cfg sync_pattern", cfg_fe.sync_pattern, 16'h1234);
  expect_eq("cfg sync_mask", cfg_fe.sync_mask, 16'h0F0F);

  // Read-only registers refuse writes and keep their value
  wr(AddrId, 32'h0, 1);
  wr(AddrVersion, 32'h0, 1);
  for (int i = 0; i < 7; i++) wr(AddrStat0 + 16'(4 * i), 32'hFFFF_FFFF, 1);
  rd_expect(AddrId, 32'h5352_4443);
  rd_expect(AddrStatus, 0);

  // Writing zeros to CTRL and STATUS has no effect and no error
  wr(AddrCtrl, 32'h0);
  wr(AddrStatus, 32'hFFFF_FFFF);
  rd_expect(AddrCtrl, 0);
  rd_expect(AddrStatus, 0);

  // Unmapped addresses
  foreach (unmapped[i]) begin
    wr(unmapped[i], 32'hFFFF_FFFF, 1);
    rd(unmapped[i], d, 1);
    expect_eq($sformatf("unmapped 0x%04h read data", unmapped[i]), d, 0);
  end
  foreach (rw_regs[i])
    rd_expect(rw_regs[i].addr,
              rw_regs[i].addr == 16'h0108 ? 32'h00AB_CDEF :
                                 rw_regs[i].addr == 16'h0140 ? 32'h5 :
                                 rw_regs[i].addr == 16'h0114 ? 32'h0F0F_1234 : rw_regs[i].reset);

  // Partial strobes are refused
  apb(1, 16'h0108, 32'h0012_3456, 4'h3, d, err);
  expect_eq("partial strobe pslverr", err, 1);
  rd_expect(16'h0108, 32'h00AB_CDEF);
  apb(1, AddrBank, 32'h1, 4'h1, d, err);
  expect_eq("partial strobe on table pslverr", err, 1);

  // Bits 1:0 of the address are ignored
  rd_expect(AddrId + 16'h3, 32'h5352_4443);
endtask

// Shadow tables over APB and the datapath read ports
task automatic test_tables();
  logic [31:0] d;
  int entries[] = '{0, 7, 15};
  int words[] = '{0, 13, 31};

  foreach (entries[e])
    foreach (words[w])
      wr(AddrBank + 16'(entries[e] * 'h80 + words[w] * 4),
         32'hB000_0000 | (entries[e] << 8) | words[w]);
  foreach (entries[e])
    foreach (words[w]) begin
      rd_expect(AddrBank + 16'(entries[e] * 'h80 + words[w] * 4),
                32'hB000_0000 | (entries[e] << 8) | words[w]);
      expect_eq("table read wait states", last_waits, 0);
    end

  // Copy 1 is the shadow after reset, and the equalizer port sees the same words
  foreach (entries[e])
    foreach (words[w]) begin
      bank_req  = 1;
      bank_copy = 1;
      bank_addr = 9'(entries[e] * 32 + words[w]);
      #0.2;
      expect_eq("bank grant", bank_gnt, 1);
      tick();
      bank_req = 0;
      expect_eq("bank port data", bank_rdata, 32'hB000_0000 | (entries[e] << 8) | words[w]);
    end

  // Threshold table and hysteresis
  for (int b = 0; b < 16; b += 15)
    for (int k = 0; k < 2; k++) wr(AddrThr + 16'(b * 8 + k * 4), 32'hC000_0000 | (b << 4) | k);
  wr(AddrThr + 16'h80, 32'h0000_1234);
  for (int b = 0; b < 16; b += 15)
    for (int k = 0; k < 2; k++) begin
      rd_expect(AddrThr + 16'(b * 8 + k * 4), 32'hC000_0000 | (b << 4) | k);
      thr_req  = 1;
      thr_copy = 1;
      thr_addr = 6'(b * 2 + k);
      tick();
      thr_req = 0;
      expect_eq("thr port data", thr_rdata, 32'hC000_0000 | (b << 4) | k);
    end
  rd_expect(AddrThr + 16'h80, 32'h0000_1234);

  // Estimator words, the last dual-reader one at 0x3098 and the last SRTR one at 0x30D8
  wr(AddrThr + 16'h98, 32'h0410_0516);
  rd_expect(AddrThr + 16'h98, 32'h0410_0516);
  thr_req  = 1;
  thr_copy = 1;
  thr_addr = 6'd38;
  tick();
  thr_req = 0;
  expect_eq("thr port estimator word", thr_rdata, 32'h0410_0516);
  wr(AddrThr + 16'hD8, 32'h0000_1085);
  rd_expect(AddrThr + 16'hD8, 32'h0000_1085);
  thr_req  = 1;
  thr_copy = 1;
  thr_addr = 6'd54;
  tick();
  thr_req = 0;
  expect_eq("thr port SRTR word", thr_rdata, 32'h0000_1085);
  wr(AddrThr + 16'hDC, 32'h0, 1);

  // The equalizer keeps the port: an APB access waits while it asks
  fork
    begin
      bank_req  = 1;
      bank_copy = 1;
      bank_addr = 9'(7 * 32 + 13);
      tick(6);
      bank_req = 0;
    end
    begin
      rd(AddrBank + 16'h0, d);
    end
  join
  expect_eq("read under equalizer traffic", d, 32'hB000_0000);
  if (last_waits < 5)
    fail($sformatf("APB table read waited %0d clocks, expected at least 5", last_waits));

  fork
    begin
      thr_req  = 1;
      thr_copy = 1;
      thr_addr = 6'd32;
      tick(3);
      thr_req = 0;
    end
    begin
      wr(AddrThr + 16'h80, 32'h0000_5678);
    end
  join
  if (last_waits < 2) fail("APB table write did not wait for the threshold port");
  rd_expect(AddrThr + 16'h80, 32'h0000_5678);

  // Write then read of one threshold word, back to back
  wr(AddrThr + 16'h08, 32'h1357_9BDF);
  rd_expect(AddrThr + 16'h08, 32'h1357_9BDF);
  expect_eq("read behind a threshold write, wait states", last_waits, 0);

  // The estimator reads the word in the access phase of its write
  fork
    begin
      wr(AddrThr + 16'h0C, 32'h2468_ACE0);
    end
    begin
      tick();
      thr_req  = 1;
      thr_copy = 1;
      thr_addr = 6'd3;
      tick();
      thr_req = 0;
      expect_eq("thr port read in the access phase of its write", thr_rdata, 32'h2468_ACE0);
    end
  join
  expect_eq("threshold write under a port read, wait states", last_waits, 0);
  rd_expect(AddrThr + 16'h0C, 32'h2468_ACE0);

  // A write that waited for the port, then the estimator and APB read the word right behind it
  fork
    begin
      wr(AddrThr + 16'h10, 32'h0F1E_2D3C);
    end
    begin
      thr_req  = 1;
      thr_copy = 1;
      thr_addr = 6'd40;
      tick(2);
      thr_req = 0;
      tick();
      thr_req  = 1;
      thr_addr = 6'd4;
      tick();
      thr_req = 0;
      expect_eq("thr port read behind a write that waited", thr_rdata, 32'h0F1E_2D3C);
    end
  join
  expect_eq("threshold write behind two port reads, wait states", last_waits, 2);
  rd_expect(AddrThr + 16'h10, 32'h0F1E_2D3C);
  thr_req  = 1;
  thr_copy = 1;
  thr_addr = 6'd4;
  tick();
  thr_req = 0;
  expect_eq("thr port read of the stored word", thr_rdata, 32'h0F1E_2D3C);
endtask

// Sector with the gate raised for one read of the given descriptors, then lowered
task automatic run_read(input int tags[$], input int lengths[$], input int tail = 20);
  int total = 0;
  foreach (tags[i]) begin
    push_desc(tags[i], lengths[i], i == tags.size() - 1);
    total += lengths[i];
  end
  tick(2);
  read_gate = 1;
  tick(total + tail);
  read_gate = 0;
  tick(4);
endtask

// Swaps at sector starts, busy copies, refused shadow writes
task automatic test_swap();
  logic [31:0] d;
  int copy_of[int];

  wr(AddrIntEnable, 32'h0);
  wr(AddrBank, 32'h1111_1111);
  wr(AddrCtrl, 32'h2);
  rd_expect(AddrCtrl, 32'h2);
  rd_expect(AddrStatus, 32'h1, 32'h7);
  wr(AddrBank, 32'h2222_2222, 1);
  wr(AddrThr, 32'h2222_2222, 1);
  tick(40);
  rd_expect(AddrStatus, 32'h1, 32'h7);
  expect_eq("active copy before any sector", bank_active, 0);

  // Sector A takes the pending swap
  out_hold = 1;
  push_desc(100, 80, 0);
  push_desc(101, 80, 0);
  push_desc(102, 80, 1);
  tick(2);
  read_gate = 1;
  wait_cycles_until(10, sec_start, "first start");
  copy_of[100] = ctx[sec_slot].table_copy;
  expect_eq("active after first swap", bank_active, 1);
  rd_expect(AddrStatus, 32'h0, 32'h7);
  rd_expect(AddrIntStatus, 32'h4, 32'h4);

  // Copy 0 is now the shadow and nothing refers to it
  wr(AddrBank, 32'h3333_3333);
  wr(AddrCtrl, 32'h2);
  tick(1);
  while (start_log.size() < 2) tick();
  copy_of[101] = ctx[sec_slot].table_copy;
  rd_expect(AddrStatus, 32'h2, 32'h7);
  wr(AddrBank, 32'h4444_4444, 1);
  wr(AddrThr + 16'h80, 32'h4444_4444, 1);
  rd_expect(AddrBank, 32'h1111_1111);
  while (start_log.size() < 3) tick();
  copy_of[102] = ctx[sec_slot].table_copy;
  expect_eq("copy of sector A", copy_of[100], 1);
  expect_eq("copy of sector B", copy_of[101], 0);
  expect_eq("copy of sector C", copy_of[102], 0);
  wr(AddrIntStatus, 32'h1F);
  tick(100);
  read_gate = 0;
  rd_expect(AddrStatus, 32'h2, 32'h7);
  expect_eq("slot of A keeps copy 1", ctx[start_slot[0]].table_copy, 1);

  // Closing beats free the slots and the old copy
  out_hold = 0;
  wait_idle();
  rd_expect(AddrStatus, 32'h0, 32'h7);
  rd_expect(AddrIntStatus, 32'h8, 32'h8);
  wr(AddrBank, 32'h5555_5555);
  rd_expect(AddrBank, 32'h5555_5555);
  bank_req  = 1;
  bank_copy = 0;
  bank_addr = 0;
  tick();
  bank_req = 0;
  expect_eq("active copy 0 keeps the word written as shadow", bank_rdata, 32'h3333_3333);
  check_records('{rec(100), rec(101), rec(102)}, "swap");

  // A request written in the clock a pending swap is taken merges with it
  wr(AddrCtrl, 32'h2);
  push_desc(103, 40, 1);
  tick(3);
  read_gate = 1;
  wr(AddrCtrl, 32'h2);
  expect_eq("one swap for two requests", bank_active, 1);
  rd_expect(AddrStatus, 32'h0, 32'h1);
  tick(60);
  read_gate = 0;
  wait_idle();
  check_records('{rec(103)}, "swap merge");
endtask

// Descriptor queue of four, and a push in the clock the queue frees a place
task automatic test_queue_full();
  for (int t = 110; t < 115; t++) push_desc(t, 30, t == 114);
  tick(10);
  expect_eq("desc_ready with four queued", desc_ready, 0);
  expect_eq("descriptors taken", accepted_tags.size(), 4);
  read_gate = 1;
  wait_cycles_until(10, sec_start, "start");
  tick(2);
  expect_eq("fifth taken the clock after the pop", accept_cyc[114], start_log[0]);
  tick(200);
  read_gate = 0;
  wait_idle();
  expect_eq("sector starts", start_log.size(), 5);
  check_records('{rec(110), rec(111), rec(112), rec(113), rec(114)}, "queue");
endtask

// Late descriptors, inside the window and DESC_LATE
task automatic test_late();
  int n;

  // The gate must be seen low once after reset before a rise counts
  tick();
  read_gate = 1;
  wait_cycles_until(10, sec_start, "start");
  tick();
  expect_eq("context before the descriptor", sec_ctx_valid, 0);
  tick(10);
  push_desc(120, 60, 1);
  wait_cycles_until(20, sec_ctx_valid, "late context");
  expect_eq("context two clocks after the descriptor", cyc, accept_cyc[120] + 2);
  tick(80);
  read_gate = 0;
  wait_idle();
  check_records('{rec(120)}, "late inside");

  // Gate falls first: the next descriptor is reported DESC_LATE under its own tag
  read_gate = 1;
  tick(20);
  read_gate = 0;
  wait_cycles_until(4, sec_abort, "abort");
  tick(10);
  push_desc(121, 40, 1);
  tick(20);
  run_read('{122}, '{30});
  wait_idle();
  check_records('{rec(121, DescLate), rec(122)}, "desc late");

  // A late descriptor that is not last abandons the rest of its read
  read_gate = 1;
  tick(15);
  read_gate = 0;
  tick(5);
  push_desc(123, 40, 0);
  push_desc(124, 40, 1);
  tick(20);
  run_read('{125}, '{30});
  wait_idle();
  check_records('{rec(123, DescLate), rec(124, Abandoned), rec(125)}, "late abandon");
  expect_eq("retire count", retire_log.size(), 3);

  // Released slots are reused: eight held sectors all find one
  out_hold = 1;
  start_slot.delete();
  run_read('{126, 127, 128, 129, 130, 131, 132, 133}, '{20, 20, 20, 20, 20, 20, 20, 20});
  n = 0;
  foreach (start_slot[i]) if (start_slot[i] < 0) n++;
  expect_eq("sectors without slot after late reads", n, 0);
  out_hold = 0;
  wait_idle();
  check_records('{rec(126), rec(127), rec(128), rec(129), rec(130), rec(131), rec(132), rec(133)},
                "slots after late");
endtask

// The gate held past a read's last sector starts no phantom sector
task automatic test_past_last();
  push_desc(140, 40, 0);
  push_desc(141, 40, 1);
  push_desc(142, 40, 1);
  tick(3);
  read_gate = 1;
  tick(300);
  expect_eq("starts while the gate is held", start_log.size(), 2);
  read_gate = 0;
  tick(5);
  read_gate = 1;
  tick(60);
  read_gate = 0;
  wait_idle();
  expect_eq("starts", start_log.size(), 3);
  check_records('{rec(140), rec(141), rec(142)}, "past last");
endtask

// Gate falling inside a read: TRUNCATED, then ABANDONED for queued and later descriptors
task automatic test_abandon();
  push_desc(150, 50, 0);
  push_desc(151, 200, 0);
  push_desc(152, 50, 0);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 2) tick();
  tick(30);
  read_gate = 0;
  tick(20);

  // The next read starts before the abandoned read's last descriptor arrives
  read_gate = 1;
  tick(10);
  expect_eq("new sector waits", sec_ctx_valid, 0);
  push_desc(153, 50, 1);
  push_desc(154, 60, 1);
  wait_cycles_until(30, sec_ctx_valid, "pairing after the abandoned read");
  expect_eq("new sector tag", sec_tag, 154);
  tick(80);
  read_gate = 0;
  wait_idle();
  check_records(
      '{rec(150), rec(151, Truncated), rec(152, Abandoned), rec(153, Abandoned), rec(154)},
      "abandon");
endtask

// Gate falls on the clock boundaries that decide the outcome
task automatic test_edges();
  int unsigned end_cyc;
  int aborts;

  // Fall in the clock of sec_end_i: a normal end, no abort, the rest abandoned
  push_desc(240, 40, 0);
  push_desc(241, 40, 1);
  tick(3);
  read_gate = 1;
  wait_cycles_until(10, sec_start, "start");
  end_cyc = cyc + 39;
  while (cyc != end_cyc) tick();
  aborts = abort_count;
  read_gate = 0;
  expect_eq("sec_end_i in the fall clock", sec_end, 1);
  tick(5);
  expect_eq("aborts for a fall in the end clock", abort_count, aborts);
  tick(20);

  // Descriptor taken in clock a and the gate low in a+1: DESC_LATE
  read_gate = 1;
  tick(10);
  push_desc(242, 40, 1);
  tick(2);
  read_gate = 0;
  tick(20);

  // Gate low in a+2: the descriptor was paired, so the sector is TRUNCATED
  read_gate = 1;
  tick(10);
  push_desc(243, 40, 1);
  tick(3);
  read_gate = 0;
  wait_idle();
  check_records('{rec(240), rec(241, Abandoned), rec(242, DescLate), rec(243, Truncated)}, "edges");
endtask

// No free slot: paired and reported NO_SLOT, never held
task automatic test_no_slot();
  int tags[$];
  int lengths[$];
  exp_rec_t want[$];
  out_hold = 1;
  for (int t = 160; t < 169; t++) begin
    tags.push_back(t);
    lengths.push_back(20);
  end
  run_read(tags, lengths);
  expect_eq("starts", start_log.size(), 9);
  for (int i = 0; i < 8; i++) expect_eq("lowest free slot", start_slot[i], i);
  expect_eq("ninth sector without slot", start_slot[8], -1);
  out_hold = 0;
  wait_idle();
  for (int t = 160; t < 168; t++) want.push_back(rec(t));
  want.push_back(rec(168, NoSlot));
  check_records(want, "no slot");
endtask

// Shortest sector that eight slots carry back to back at the latency limit
task automatic run_min_sector(input int extent, output int no_slot);
  int tags[$];
  int lengths[$];
  out_latency = 1800;
  for (int t = 0; t < 24; t++) begin
    tags.push_back(1000 + t);
    lengths.push_back(extent);
  end
  run_read(tags, lengths);
  no_slot = 0;
  foreach (start_slot[i]) if (start_slot[i] < 0) no_slot++;
  expect_eq("starts", start_slot.size(), 24);
  wait_idle(4000);
endtask

task automatic test_min_sector();
  int no_slot;
  run_min_sector(258, no_slot);
  expect_eq("sectors without slot at 258 clocks", no_slot, 0);
  hw_reset();
  run_min_sector(257, no_slot);
  if (no_slot == 0) fail("257-clock sectors never ran out of slots");
endtask

// Forty short sectors behind a held output. The descriptor port closes once 32 sectors are
// tracked or queued, so the sector after them waits for its descriptor and turns DESC_LATE.
task automatic test_in_flight();
  int tags[$];
  int lengths[$];
  for (int t = 0; t < 40; t++) begin
    tags.push_back(300 + t);
    lengths.push_back(20);
  end
  out_hold = 1;
  pushed_tag.delete();
  pushed_status.delete();
  run_read(tags, lengths);
  tick(50);
  expect_eq("descriptors taken with the output held", accepted_tags.size(), TrackDepth);
  expect_eq("desc_ready with every place reserved", desc_ready, 0);
  expect_eq("records written with the output held", pushed_tag.size(), 0);
  out_hold = 0;
  wait_idle(8000);
  expect_eq("records", pushed_tag.size(), 40);
  foreach (pushed_tag[i]) begin
    int want = (i < NumSlots) ? 0 : (i < TrackDepth) ? NoSlot : (i == TrackDepth) ? DescLate :
        Abandoned;
    expect_eq($sformatf("record %0d tag", i), pushed_tag[i], 300 + i);
    expect_eq($sformatf("record %0d status", i), pushed_status[i], want);
  end

  // Only the status FIFO, which nobody reads here, drops records
  rd_expect(AddrCntLost, 40 - StatDepth);

  // A datapath reset with every place taken writes a FLUSHED record for each tracked sector
  hw_reset();
  accepted_tags.delete();
  pushed_tag.delete();
  pushed_status.delete();
  out_hold = 1;
  for (int t = 0; t < 40; t++) push_desc(400 + t, 20, t == 39);
  tick(2);
  read_gate = 1;
  tick(TrackDepth * 20 + 60);
  expect_eq("descriptors taken before the reset", accepted_tags.size(), TrackDepth);
  wr(AddrCtrl, 32'h1);
  tick(100);
  read_gate = 0;
  out_hold = 0;
  wait_idle(8000);
  expect_eq("records after the reset", pushed_tag.size(), 40);
  foreach (pushed_tag[i]) begin
    expect_eq($sformatf("record %0d tag after the reset", i), pushed_tag[i], 400 + i);
    if (i < TrackDepth && (pushed_status[i] & Flushed) == 0)
      fail($sformatf("in_flight: tag %0d tracked at the reset has status 0x%02x", pushed_tag[i],
                     pushed_status[i]));
  end
endtask

// Status FIFO full: drop, sticky flag, counter, and a pop in the push clock
task automatic test_stat_full();
  logic [31:0] d;
  int tags[$];
  int lengths[$];
  exp_rec_t want[$];

  out_latency = 4;
  for (int t = 170; t < 187; t++) begin
    tags.push_back(t);
    lengths.push_back(20);
  end
  run_read(tags, lengths);
  wait_idle();
  rd_expect(AddrStatus, 32'h0001_1000, 32'h0001_1F00);
  rd_expect(AddrCntLost, 1);
  rd_expect(AddrIntStatus, 32'h2, 32'h2);
  for (int t = 170; t < 186; t++) want.push_back(rec(t));
  check_records(want, "full");
  rd_expect(AddrStatus, 32'h0001_0000, 32'h0001_1F00);
  wr(AddrStatus, 32'h0001_0000);
  rd_expect(AddrStatus, 32'h0, 32'h0001_1F00);
  wr(AddrCntLost, 0);
  rd_expect(AddrCntLost, 0);

  // A record pushed into a full FIFO in the clock of a pop is dropped
  tags.delete();
  lengths.delete();
  for (int t = 190; t < 206; t++) begin
    tags.push_back(t);
    lengths.push_back(20);
  end
  run_read(tags, lengths);
  wait_idle();
  out_hold = 1;
  run_read('{206}, '{20});
  tick(4);
  rd_expect(AddrStatus, 32'h0000_1000, 32'h0001_1F00);
  out_hold = 0;
  tick(2);
  expect_eq("record push aligned with the pop", stat_push, 1);
  rd(AddrStat6, d);
  tick(4);
  rd_expect(AddrStatus, 32'h0001_0F00, 32'h0001_1F00);
  rd_expect(AddrCntLost, 1);
  want.delete();
  for (int t = 191; t < 206; t++) want.push_back(rec(t));
  check_records(want, "pop in push clock");

  // Not full: pop and push in one clock keep both
  run_read('{207}, '{20});
  wait_idle();
  for (int i = 0; i < 6; i++) rd(AddrStat0 + 16'(4 * i), d);
  out_hold = 1;
  run_read('{208}, '{20});
  tick(10);
  out_hold = 0;
  tick(2);
  expect_eq("second push aligned with the pop", stat_push, 1);
  rd(AddrStat6, d);
  wait_idle();
  check_records('{rec(208)}, "pop and push");
endtask

// Datapath reset with several sectors live
task automatic test_dp_reset();
  int starts;
  int unsigned flush_cyc;
  logic [31:0] d;

  wr(AddrBank + 16'h4, 32'h7777_7777);
  wr(16'h0108, 32'h0012_3456);
  out_hold = 1;
  out_open_head = 1;
  push_desc(210, 40, 0);
  push_desc(211, 40, 0);
  push_desc(212, 40, 0);
  push_desc(213, 400, 0);
  push_desc(214, 40, 1);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 4) tick();
  tick(20);
  ack_delay = 30;
  wr(AddrCtrl, 32'h1);
  rd_expect(AddrCtrl, 32'h1, 32'h1);
  rd_expect(AddrStatus, 32'h4, 32'h4);
  expect_eq("desc_ready during the flush", desc_ready, 0);

  // A read whose gate rises while the flush is requested gets no sector
  starts = start_log.size();
  read_gate = 0;
  tick(3);
  read_gate = 1;
  wait_cycles_until(100, flush, "flush pulse");
  expect_eq("no start during the flush request", start_log.size(), starts);
  flush_cyc = cyc;
  push_desc(215, 40, 1);
  tick();
  expect_eq("flush pulse length", flush, 0);
  rd_expect(AddrId, 32'h5352_4443);
  expect_eq("APB wait states after the flush", last_waits, 0);
  tick(2);
  expect_eq("descriptor taken in the first clock after the flush", accept_cyc[215], flush_cyc + 1);
  out_hold = 0;
  out_open_head = 0;
  starts = start_log.size();
  tick(100);
  expect_eq("no start while the gate stays high", start_log.size(), starts);
  rd_expect(AddrStatus, 32'h0, 32'h7);
  rd_expect(AddrCtrl, 32'h0, 32'h1);
  rd_expect(AddrIntStatus, 32'h10, 32'h10);
  expect_eq("flush pulses", flush_count, 1);
  read_gate = 0;
  push_desc(216, 40, 1);
  tick(5);
  read_gate = 1;
  tick(60);
  read_gate = 0;
  wait_idle();
  rd_expect(AddrBank + 16'h4, 32'h7777_7777);
  rd_expect(16'h0108, 32'h0012_3456);
  check_records(
      '{
          rec(210, Truncated),
          rec(211, Flushed),
          rec(212, Flushed),
          rec(213, Flushed),
          rec(214, Abandoned),
          rec(215, DescLate),
          rec(216)
      },
      "dp reset");
endtask

// Datapath reset with no packet open at the output, so every paired sector is flushed
task automatic test_dp_reset_idle();
  int pushes_before;

  out_hold = 1;
  out_open_head = 0;
  push_desc(230, 40, 0);
  push_desc(231, 40, 0);
  push_desc(232, 400, 0);
  push_desc(233, 40, 1);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 3) tick();
  tick(20);
  ack_delay = 5;
  pushes_before = stat_pushes;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  expect_eq("flush_o in the clock after the acknowledge", cyc, ack_cyc + 1);
  expect_eq("records before the flush", stat_pushes, pushes_before);
  out_hold  = 0;
  read_gate = 0;
  tick(5);
  push_desc(234, 40, 1);
  read_gate = 1;
  tick(60);
  read_gate = 0;
  wait_idle();
  rd_expect(AddrIntStatus, 32'h10, 32'h10);
  expect_eq("flush pulses", flush_count, 1);
  check_records(
      '{rec(230, Flushed), rec(231, Flushed), rec(232, Flushed), rec(233, Abandoned), rec(234)},
      "dp reset idle");
endtask

// Datapath reset with all eight slots live and the gate high until after the flush
task automatic test_dp_reset_slots();
  int tags[$];
  int lengths[$];
  exp_rec_t want[$];
  int aborts;
  int starts;

  out_hold = 1;
  out_open_head = 0;
  for (int t = 260; t < 268; t++) push_desc(t, (t == 267) ? 400 : 20, t == 267);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 8) tick();
  tick(20);
  foreach (start_slot[i]) expect_eq("slot before the reset", start_slot[i], i);

  aborts = abort_count;
  ack_delay = 5;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  out_hold = 0;

  // The flush ends sector 267, so the later fall of the gate must not abort it
  starts   = start_log.size();
  tick(50);
  expect_eq("no start while the gate stays high", start_log.size(), starts);
  read_gate = 0;
  tick(5);
  expect_eq("abort pulses after the flush", abort_count, aborts);
  wait_idle();
  for (int t = 260; t < 268; t++) want.push_back(rec(t, Flushed));
  check_records(want, "dp reset slots");

  // The reset freed every slot, so ten more sectors all find one
  start_slot.delete();
  for (int t = 270; t < 280; t++) begin
    tags.push_back(t);
    lengths.push_back(20);
  end
  run_read(tags, lengths);
  wait_idle();
  expect_eq("starts after the reset", start_slot.size(), 10);
  foreach (start_slot[i])
    if (start_slot[i] < 0) fail($sformatf("sector %0d after the reset got NO_SLOT", 270 + i));
  want.delete();
  for (int t = 270; t < 280; t++) want.push_back(rec(t));
  check_records(want, "after dp reset slots");
endtask

// Hardware reset in mid-traffic, with a descriptor and an APB access right after
task automatic test_hw_reset();
  int unsigned release_cyc;

  wr(16'h0108, 32'h0012_3456);
  wr(AddrIntEnable, 32'h1);
  push_desc(220, 60, 0);
  push_desc(221, 60, 0);
  push_desc(222, 60, 1);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 2) tick();
  wait_cycles_until(200, irq, "record interrupt");

  rst_n = 0;
  #0.2;
  expect_eq("desc_ready in reset", desc_ready, 0);
  expect_eq("pready in reset", pready, 0);
  expect_eq("irq in reset", irq, 0);
  desc_q.delete();
  push_desc(223, 50, 1);
  tick(3);
  expect_eq("desc_ready in reset", desc_ready, 0);
  expect_eq("nothing taken in reset", accept_cyc.exists(223), 0);
  rst_n = 1;
  release_cyc = cyc;
  start_log.delete();
  start_slot.delete();
  rd_expect(AddrId, 32'h5352_4443);
  expect_eq("APB wait states after reset", last_waits, 0);
  expect_eq("descriptor taken in the second clock after reset", accept_cyc[223], release_cyc + 1);
  rd_expect(16'h0108, 32'h0040_0000);
  rd_expect(AddrStatus, 32'h0);
  rd_expect(AddrIntEnable, 32'h0);
  rd_expect(AddrStat0, 32'h0);
  tick(40);
  expect_eq("no start with the gate high across reset", start_log.size(), 0);
  read_gate = 0;
  tick(3);
  read_gate = 1;
  tick(70);
  read_gate = 0;
  wait_idle();
  check_records('{rec(223)}, "hw reset");
endtask

// Datapath reset that closes the packet of a sector still on the media. The front end goes on
// reporting for the freed slot until flush_o, and the next sector in that slot must count only
// its own reports.
task automatic test_dp_reset_late();
  out_open_media = 1;
  close_gap = 8;
  push_desc(240, 400, 1);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 1) tick();
  tick(30);
  late_reports = 0;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  if (late_reports <= close_gap)
    fail($sformatf("%0d reports after the closing beat, expected more than %0d", late_reports,
                   close_gap));
  out_open_media = 0;
  read_gate = 0;
  tick(5);
  run_read('{241}, '{40});
  wait_idle();
  expect_eq("slot of the closed sector", start_slot[0], 0);
  expect_eq("slot of the next sector", start_slot[1], 0);
  check_records('{rec(240, Truncated), rec(241)}, "dp reset late reports");
endtask

// Global counters, per-sector counters and interrupts
task automatic test_counters();
  logic [31:0] d;

  overflow_cols = 3;
  tick();
  overflow_cols = 4;
  tick();
  overflow_cols = 0;
  overrun = 1;
  tick();
  overrun = 0;
  eb_lost = 1;
  tick(2);
  eb_lost = 0;
  tick(2);
  rd_expect(AddrCntOvf, 7);
  rd_expect(AddrCntOverrun, 1);
  rd_expect(AddrCntEbLost, 2);
  wr(AddrCntEbLost, 0);
  rd_expect(AddrCntEbLost, 0);

  // A read in the clock of an increment returns the value before it
  fork
    begin
      overrun = 1;
      tick();
      overrun = 0;
    end
    rd_expect(AddrCntOverrun, 1);
  join
  rd_expect(AddrCntOverrun, 2);

  // A clear in the clock of an increment keeps the increment
  fork
    begin
      overflow_cols = 2;
      tick();
      overflow_cols = 0;
    end
    wr(AddrCntOvf, 32'h0);
  join
  rd_expect(AddrCntOvf, 2);
  wr(AddrCntOverrun, 32'h0);
  rd_expect(AddrCntOverrun, 0);

  // Per-sector counters of several sectors, with different tags
  run_read('{231, 232, 233, 234, 235}, '{40, 40, 40, 40, 40});
  wait_idle();
  check_records('{rec(231), rec(232), rec(233), rec(234), rec(235)}, "counters");

  // Interrupt enable, W1C, and an event in the clock of the clearing write
  wr(AddrIntStatus, 32'h1F);
  wr(AddrIntEnable, 32'h1);
  expect_eq("irq with nothing pending", irq, 0);
  out_hold = 1;
  run_read('{236}, '{30});
  tick(10);
  out_hold = 0;
  tick(2);
  expect_eq("push aligned with the clearing write", stat_push, 1);
  wr(AddrIntStatus, 32'h1);
  rd_expect(AddrIntStatus, 32'h1, 32'h1F);
  expect_eq("irq with RECORD pending", irq, 1);
  wr(AddrIntStatus, 32'h1);
  tick();
  expect_eq("irq after clear", irq, 0);
  wr(AddrIntEnable, 32'h0);
  check_records('{rec(236)}, "irq");
endtask

// Every global counter keeps its count through its own reads, refused writes to it and
// accesses to other registers. Only a write to its own address clears it.
task automatic test_counter_hold();
  logic [15:0] counters[4] = '{AddrCntOvf, AddrCntOverrun, AddrCntLost, AddrCntEbLost};
  logic [31:0] counts[4] = '{5, 3, 4, 2};
  logic [31:0] d;
  bit err;
  int tags[$];
  int lengths[$];
  exp_rec_t want[$];

  // Four records dropped by a status FIFO that nobody reads
  out_latency = 4;
  for (int t = 240; t < 260; t++) begin
    tags.push_back(t);
    lengths.push_back(20);
  end
  run_read(tags, lengths);
  wait_idle();

  // Increments of the other three
  overflow_cols = 5;
  tick();
  overflow_cols = 0;
  overrun = 1;
  tick(3);
  overrun = 0;
  eb_lost = 1;
  tick(2);
  eb_lost = 0;
  tick();

  // Reads back to back
  foreach (counters[c]) begin
    rd_expect(counters[c], counts[c]);
    rd_expect(counters[c], counts[c]);
  end

  // Writes elsewhere
  wr(AddrIntStatus, 32'h1F);
  wr(AddrIntEnable, 32'h1F);
  wr(AddrIntEnable, 32'h0);
  wr(AddrStatus, 32'h0001_0000);
  rd(16'h0108, d);
  wr(16'h0108, d);
  wr(16'h0000, 32'h0, 1);
  foreach (counters[c]) rd_expect(counters[c], counts[c]);

  // Refused writes to the counters themselves
  foreach (counters[c]) begin
    apb(1, counters[c], 32'h0, 4'h7, d, err);
    expect_eq($sformatf("partial strobe to counter 0x%04h pslverr", counters[c]), err, 1);
  end
  foreach (counters[c]) rd_expect(counters[c], counts[c]);

  // A clear takes only its own counter
  foreach (counters[c]) begin
    wr(counters[c], 32'hFFFF_FFFF);
    foreach (counters[k]) rd_expect(counters[k], (k <= c) ? 32'h0 : counts[k]);
  end

  for (int t = 240; t < 256; t++) want.push_back(rec(t));
  check_records(want, "counter_hold");
endtask

// Random reads, late descriptors, early gate falls and datapath resets on a fixed seed.
// Every taken descriptor must come back as exactly one record, in the order taken.
task automatic test_random();
  int seen[8] = '{default: 0};
  int next_tag = 300;
  int got[$];
  int k, total, fall_at, reset_at;
  bit late;
  logic [31:0] w[7];
  bit valid;

  for (int r = 0; r < 150; r++) begin
    k = ($urandom_range(0, 4) == 0) ? $urandom_range(5, 10) : $urandom_range(1, 4);
    late = ($urandom_range(0, 4) == 0);
    out_latency = $urandom_range(4, 400);
    out_open_head = $urandom_range(0, 1);
    ack_delay = $urandom_range(0, 20);
    total = 0;
    for (int i = 0; i < k; i++) begin
      int len = ($urandom_range(0, 3) == 0) ? 20 : $urandom_range(20, 120);
      if (!late) push_desc(next_tag + i, len, i == k - 1);
      total += len;
    end
    fall_at  = ($urandom_range(0, 2) == 0) ? $urandom_range(3, total) : total + 20;
    reset_at = ($urandom_range(0, 7) == 0) ? $urandom_range(1, fall_at) : -1;
    if (trace)
      $display(
          "[%0d] read %0d: tags %0d..%0d late %0d fall %0d reset %0d",
          cyc,
          r,
          next_tag,
          next_tag + k - 1,
          late,
          fall_at,
          reset_at
      );
    tick($urandom_range(1, 5));
    read_gate = 1;
    if (late) begin
      int wait_for = $urandom_range(1, 40);
      tick(wait_for);
      for (int i = 0; i < k; i++) push_desc(next_tag + i, $urandom_range(20, 120), i == k - 1);
    end
    // Software polls the status FIFO while the read runs
    begin
      int unsigned start_cyc = cyc;
      bit reset_done = 0;
      while (cyc < start_cyc + fall_at) begin
        if (!reset_done && reset_at >= 0 && cyc >= start_cyc + reset_at && !flush_busy) begin
          wr(AddrCtrl, 32'h1);
          reset_done = 1;
        end else if (cyc % 32 == 0) begin
          read_record(valid, w);
          if (valid) begin
            got.push_back(int'(w[0][15:0]));
            for (int b = 0; b < 8; b++) if (w[0][16+b]) seen[b]++;
          end
        end else begin
          tick();
        end
      end
    end
    read_gate = 0;

    next_tag += k;

    // Sometimes a whole read arrives only after its gate fell
    if ($urandom_range(0, 7) == 0) begin
      k = $urandom_range(1, 3);
      tick($urandom_range(2, 10));
      read_gate = 1;
      tick($urandom_range(2, 30));
      read_gate = 0;
      tick($urandom_range(0, 5));
      for (int i = 0; i < k; i++) push_desc(next_tag + i, $urandom_range(20, 120), i == k - 1);
      next_tag += k;
    end
    tick($urandom_range(2, 30));
    do begin
      read_record(valid, w);
      if (valid) begin
        got.push_back(int'(w[0][15:0]));
        for (int b = 0; b < 8; b++) if (w[0][16+b]) seen[b]++;
      end
    end while (valid);
  end

  wait_idle(8000);
  do begin
    read_record(valid, w);
    if (valid) got.push_back(int'(w[0][15:0]));
  end while (valid);

  // Records may only be missing where the status FIFO overflowed, and that is counted
  begin
    logic [31:0] lost;
    int pos = 0;
    int skipped = 0;
    rd(AddrCntLost, lost);
    foreach (got[i]) begin
      while (pos < accepted_tags.size() && accepted_tags[pos] != got[i]) begin
        pos++;
        skipped++;
      end
      if (pos == accepted_tags.size()) begin
        fail($sformatf("random: record %0d with tag %0d is out of descriptor order", i, got[i]));
        break;
      end
      pos++;
    end
    skipped += accepted_tags.size() - pos;
    expect_eq("random: records missing against records lost", skipped, lost);
    if (lost > 8) fail($sformatf("random: %0d records lost, the test drains too slowly", lost));
  end
  $display("random: %0d descriptors, %0d records, %0d datapath resets", accepted_tags.size(),
           got.size(), flush_count);
  $display(
      "random: status bits seen DESC_LATE %0d TRUNCATED %0d FLUSHED %0d NO_SLOT %0d ABANDONED %0d",
      seen[1], seen[2], seen[5], seen[6], seen[7]);
  if (seen[1] == 0 || seen[2] == 0 || seen[5] == 0 || seen[6] == 0 || seen[7] == 0)
    fail("random: a status outcome never occurred");
endtask

// Sync deadline of a sector waiting for its descriptor, and the gate-rise flag of every start
task automatic test_deadline();
  int unsigned s;
  int qd;
  int aborts;
  int starts;

  // A window from sample 64 of 1,201 samples closes in sector clock 317
  wr(16'h0118, {16'd1201, 16'd64});
  qd = (64 + 1201 + 3) / 4;

  // Gate-rise flag of a read's first sector and of the chained one
  push_desc(161, 600, 0);
  push_desc(162, 40, 1);
  tick(3);
  read_gate = 1;
  wait_cycles_until(10, sec_start, "start");
  expect_eq("gate-rise start", sec_first, 1);
  tick();
  wait_cycles_until(700, sec_start, "chained start");
  expect_eq("chained start", sec_first, 0);
  tick(60);
  read_gate = 0;
  wait_idle();
  check_records('{rec(161), rec(162)}, "deadline first flag");

  // Taken in sector clock qd-3: pairs, with the context valid in qd-1
  read_gate = 1;
  wait_cycles_until(10, sec_start, "late start");
  s = cyc;
  while (cyc != s + qd - 4) tick();
  push_desc(163, 40, 1);
  wait_cycles_until(10, sec_ctx_valid, "pairing at the deadline");
  expect_eq("descriptor taken in sector clock qd-3", accept_cyc[163], s + qd - 3);
  expect_eq("context valid in sector clock qd-1", cyc, s + qd - 1);
  tick(60);
  read_gate = 0;
  wait_idle();
  check_records('{rec(163)}, "paired in time");

  // Taken in sector clock qd-2: too late, the sector aborts in qd and the read ends there
  aborts = abort_count;
  read_gate = 1;
  wait_cycles_until(10, sec_start, "late start");
  s = cyc;
  while (cyc != s + qd - 3) tick();
  push_desc(164, 40, 0);
  push_desc(165, 40, 0);
  push_desc(166, 40, 1);
  wait_cycles_until(10, sec_abort, "deadline abort");
  expect_eq("abort in sector clock qd", cyc, s + qd);
  expect_eq("descriptor taken in sector clock qd-2", accept_cyc[164], s + qd - 2);
  expect_eq("context never valid", sec_ctx_valid, 0);
  starts = start_log.size();
  tick(300);
  expect_eq("no start while the gate stays high", start_log.size(), starts);
  read_gate = 0;
  tick(10);
  expect_eq("one abort for the late sector", abort_count, aborts + 1);

  // The gate fall after the deadline abandons nothing more
  push_desc(167, 40, 1);
  tick(5);
  read_gate = 1;
  tick(80);
  read_gate = 0;
  wait_idle();
  check_records('{rec(164, DescLate), rec(165, Abandoned), rec(166, Abandoned), rec(167)},
                "deadline late");

  // A gate fall in sector clock qd-1 gives one abort, in qd
  aborts = abort_count;
  read_gate = 1;
  wait_cycles_until(10, sec_start, "late start");
  s = cyc;
  while (cyc != s + qd - 1) tick();
  read_gate = 0;
  tick(2);
  expect_eq("one abort for the fall at the deadline", abort_count, aborts + 1);
  push_desc(168, 40, 1);
  tick(5);
  run_read('{169}, '{40});
  wait_idle();
  check_records('{rec(168, DescLate), rec(169)}, "fall at the deadline");
endtask

// More late sectors than the owed count holds: pairing is given up until a datapath reset
task automatic test_pair_lost();
  logic [31:0] d;
  int starts;
  int late_seen;
  int n;

  // The shortest window, so the deadline comes 16 clocks into each read
  wr(16'h0118, {16'd0, 16'd64});
  wr(AddrIntEnable, 32'h0);
  for (int r = 0; r < 255; r++) begin
    read_gate = 1;
    tick(24);
    read_gate = 0;
    tick(2);
  end
  expect_eq("owed descriptors at the limit", u_sequencer.late_q, 255);
  expect_eq("pairing kept", pair_lost, 0);
  rd_expect(AddrStatus, 32'h0, 32'h8);

  // The 256th late sector can't be counted
  read_gate = 1;
  tick(24);
  read_gate = 0;
  tick(2);
  expect_eq("pairing lost", pair_lost, 1);
  expect_eq("owed count held", u_sequencer.late_q, 255);
  rd_expect(AddrStatus, 32'h8, 32'h8);
  starts = start_log.size();
  read_gate = 1;
  tick(40);
  read_gate = 0;
  expect_eq("no start with the pairing lost", start_log.size(), starts);

  // Every descriptor is retired, the first of each read DESC_LATE and the rest ABANDONED
  for (int t = 0; t < 258; t++) push_desc(1000 + t, 40, t != 256);
  n = 0;
  while (retire_log.size() < 258 && n < 20000) begin
    tick();
    n++;
    if (stat_push) rd(AddrStat6, d);
  end
  expect_eq("descriptors retired", retire_log.size(), 258);
  late_seen = 0;
  foreach (retire_log[i]) begin
    if (retire_log[i] >> 16 == DescLate) late_seen++;
    expect_eq($sformatf("retired tag %0d", i), retire_log[i] & 16'hFFFF, 1000 + i);
  end
  expect_eq("DESC_LATE retires", late_seen, 257);
  expect_eq("last retire abandoned", retire_log[257] >> 16, Abandoned);
  expect_eq("pairing still lost", pair_lost, 1);
  wait_idle();
  for (int i = 0; i < 16; i++) rd(AddrStat6, d);

  // A datapath reset restores the pairing as soon as it is requested. The output holds its beat
  // for 5,000 clocks, and a read that starts 1,000 clocks into the flush is owed a descriptor.
  ack_delay = 5000;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(10, flush_req, "flush request");
  expect_eq("pairing restored with the request", pair_lost, 0);
  expect_eq("owed count cleared", u_sequencer.late_q, 0);
  rd_expect(AddrStatus, 32'h4, 32'hC);
  tick(1000);
  starts = start_log.size();
  read_gate = 1;
  tick(40);
  read_gate = 0;
  tick(2);
  expect_eq("no start during the flush", start_log.size(), starts);
  expect_eq("read during the flush owed", u_sequencer.late_q, 1);
  expect_eq("flush still requested", flush_req, 1);
  wait_cycles_until(5000, flush, "flush pulse");
  ack_delay = 3;
  tick(10);
  rd_expect(AddrStatus, 32'h0, 32'hC);

  // The owed descriptor is retired, and the next read pairs with the ones after it
  wr(16'h0118, {16'd256, 16'd64});
  wr(AddrStatus, 32'h1_0000);
  push_desc(172, 40, 1);
  run_read('{170, 171}, '{40, 40});
  wait_idle();
  check_records('{rec(172, DescLate), rec(170), rec(171)}, "after the lost pairing");
endtask

// Late read whose last retire meets its gate fall, then a read queued before its rise.
// Tags: base (abandoned read), base+1 (its last, arriving late), base+2 and base+3 (late read),
// base+4 and base+5 (next read).
task automatic run_late_last_fall(input bit after_abandon, input int k, output bit same_clock);
  int base = (after_abandon ? 700 : 600) + 10 * k;
  int late_tag = base + 2;
  int last_tag = base + 3;
  int next_tag = base + 4;
  int next_last = base + 5;
  string name;
  int unsigned taken;
  int n;
  int retired[$];
  exp_rec_t want[$];

  same_clock = 0;
  name = after_abandon ? "after abandon" : "plain";
  name = $sformatf("late_last_fall %s k=%0d", name, k);
  hw_reset();
  tick(2);

  // Abandoned read, its gate falling inside the first sector
  if (after_abandon) begin
    push_desc(base, 40, 0);
    tick(3);
    read_gate = 1;
    wait_cycles_until(10, sec_start, "abandoned read start");
    tick(20);
    read_gate = 0;
    tick(10);
    want.push_back(rec(base, Truncated));
  end

  // Late read
  read_gate = 1;
  wait_cycles_until(10, sec_start, "late read start");
  tick();
  wait_cycles_until(400, sec_abort, "deadline abort");
  expect_eq($sformatf("%s: late sector context", name), sec_ctx_valid, 0);
  tick(5);
  if (after_abandon) begin
    push_desc(base + 1, 40, 1);
    retired.push_back((Abandoned << 16) | (base + 1));
  end
  push_desc(late_tag, 40, 0);
  push_desc(last_tag, 40, 1);
  retired.push_back((DescLate << 16) | late_tag);
  retired.push_back((Abandoned << 16) | last_tag);

  // Gate falls k clocks after the last descriptor is taken
  n = 0;
  while (!(desc_valid && desc_ready && desc.tag == 16'(last_tag))) begin
    tick();
    if (++n > 50) begin
      fail($sformatf("%s: last descriptor never taken", name));
      return;
    end
  end
  taken = cyc;
  while (cyc != taken + k) tick();
  read_gate = 0;
  same_clock = retire_valid && retire_ready && retire_tag == 16'(last_tag);
  tick(10);

  expect_eq($sformatf("%s: retires after the fall", name), retire_log.size(), retired.size());
  foreach (retired[i])
    if (i < retire_log.size())
      expect_eq($sformatf("%s: retire %0d", name, i), retire_log[i], retired[i]);
  foreach (retired[i]) want.push_back(rec(retired[i] & 16'hFFFF, retired[i] >> 16));

  // Next read, queued before its gate rises
  push_desc(next_tag, 40, 0);
  push_desc(next_last, 40, 1);
  n = 0;
  while (!accept_cyc.exists(next_last) && n < 20) begin
    tick();
    n++;
  end
  tick(3);
  expect_eq($sformatf("%s: next read descriptors taken", name), accept_cyc.exists(next_last), 1);
  expect_eq($sformatf("%s: retires before the next rise", name), retire_log.size(),
            retired.size());

  read_gate = 1;
  wait_cycles_until(10, sec_start, "next read start");
  expect_eq($sformatf("%s: first sector context", name), sec_ctx_valid, 1);
  expect_eq($sformatf("%s: first sector tag", name), sec_tag, next_tag);
  expect_eq($sformatf("%s: first sector status", name), sec_status, 0);
  expect_eq($sformatf("%s: first sector gate-rise flag", name), sec_first, 1);
  tick();
  wait_cycles_until(100, sec_start, "chained start");
  expect_eq($sformatf("%s: second sector context", name), sec_ctx_valid, 1);
  expect_eq($sformatf("%s: second sector tag", name), sec_tag, next_last);
  expect_eq($sformatf("%s: second sector status", name), sec_status, 0);
  expect_eq($sformatf("%s: second sector gate-rise flag", name), sec_first, 0);
  tick(60);
  read_gate = 0;
  wait_idle();
  expect_eq($sformatf("%s: retires at the end", name), retire_log.size(), retired.size());
  want.push_back(rec(next_tag));
  want.push_back(rec(next_last));
  check_records(want, name);
endtask

// Gate fall swept across the retire of a late read's last descriptor, alone and after an
// abandoned read. The retire in the fall clock must close the read, so the next read pairs.
task automatic test_late_last_fall();
  bit same_clock;
  int hits;
  string name;
  for (int variant = 0; variant < 2; variant++) begin
    name = variant == 1 ? "after abandon" : "plain";
    hits = 0;
    for (int k = 0; k <= 5; k++) begin
      run_late_last_fall(variant == 1, k, same_clock);
      if (same_clock) begin
        hits++;
        $display("late_last_fall: %s, last retire in the gate-fall clock at k=%0d", name, k);
      end
    end
    if (hits != 1)
      fail($sformatf("late_last_fall: %s, last retire in the gate-fall clock for %0d offsets", name,
                     hits));
  end
endtask

// A waiting chained sector ended by a gate fall or by a datapath reset ends its read, so a
// later reset or a fall with no sector must not abandon the owed descriptor

// Killed by the reset, and the gate falls after the flush
task automatic test_kill_flush_fall();
  wr(16'h0118, {16'd4000, 16'd64});
  push_desc(500, 40, 0);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 2) tick();
  tick(20);
  expect_eq("chained sector waits", sec_ctx_valid, 0);
  ack_delay = 3;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  tick(10);
  read_gate = 0;
  tick(10);
  push_desc(501, 40, 0);
  push_desc(502, 40, 1);
  tick(20);
  run_read('{503}, '{40});
  wait_idle();
  check_records('{rec(500), rec(501, DescLate), rec(502, Abandoned), rec(503)},
                "kill by flush, then fall");
endtask

// Killed by the gate fall, and a reset is taken before the owed descriptor arrives
task automatic test_kill_fall_flush();
  wr(16'h0118, {16'd4000, 16'd64});
  push_desc(510, 40, 0);
  tick(3);
  read_gate = 1;
  while (start_log.size() < 2) tick();
  tick(20);
  expect_eq("chained sector waits", sec_ctx_valid, 0);
  read_gate = 0;
  wait_cycles_until(4, sec_abort, "abort");
  tick(10);
  ack_delay = 3;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  tick(10);
  push_desc(511, 40, 0);
  push_desc(512, 40, 1);
  tick(20);
  run_read('{513}, '{40});
  wait_idle();
  check_records('{rec(510), rec(511, DescLate), rec(512, Abandoned), rec(513)},
                "kill by fall, then flush");
endtask

// The read's last descriptor retires in the clock of the gate fall, after a deadline abort and
// after a reset taken mid-read. Both must pass with the abandon rule on the updated read state.
task automatic test_fall_retire_last();
  int n;

  wr(16'h0118, {16'd0, 16'd64});
  read_gate = 1;
  wait_cycles_until(40, sec_abort, "deadline abort");
  tick(5);
  push_desc(530, 40, 0);
  push_desc(531, 40, 1);
  n = 0;
  while (!(retire_valid && retire_tag == 531) && n < 40) begin
    tick();
    n++;
  end
  expect_eq("retire of 531 offered", retire_valid && retire_tag == 531, 1);
  read_gate = 0;
  tick();
  expect_eq("retire of 531 in the fall clock", retire_log.size(), 2);
  tick(10);
  wr(16'h0118, {16'd4000, 16'd64});
  run_read('{532}, '{40});
  wait_idle();
  check_records('{rec(530, DescLate), rec(531, Abandoned), rec(532)}, "deadline, last at fall");

  retire_log.delete();
  push_desc(540, 400, 0);
  tick(3);
  read_gate = 1;
  wait_cycles_until(10, sec_start, "start");
  tick(20);
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(100, flush, "flush pulse");
  push_desc(541, 40, 1);
  n = 0;
  while (!(retire_valid && retire_tag == 541) && n < 80) begin
    tick();
    n++;
  end
  expect_eq("retire of 541 offered", retire_valid && retire_tag == 541, 1);
  read_gate = 0;
  tick();
  expect_eq("retire of 541 in the fall clock", retire_log.size(), 1);
  tick(10);
  run_read('{542}, '{40});
  wait_idle();
  check_records('{rec(540, Flushed), rec(541, Abandoned), rec(542)}, "reset, last at fall");
endtask

// Shortest window and 256 reads without a descriptor, so the last late sector can't be counted
task automatic lose_pairing();
  wr(16'h0118, {16'd0, 16'd64});
  for (int r = 0; r < 256; r++) begin
    read_gate = 1;
    tick(24);
    read_gate = 0;
    tick(2);
  end
  expect_eq("pairing given up", pair_lost, 1);
endtask

// With pairing given up, the first descriptor of a read is retired and the rest of that read is
// never offered. The datapath reset is written k clocks after the descriptor is offered. At k=0
// the sequencer sees the reset in the clock it takes the descriptor, which is then retired after
// the flush.
// Tags: base (the half-retired read), base+1 (a one-descriptor read after the reset), base+2 to
// base+4 (a three-descriptor read after it).
task automatic run_lost_reset_open(input int k, output bit same_clock);
  int base = 800 + 10 * k;
  string name;
  int retire_cyc = -1;
  int reset_cyc = -1;
  int n;

  same_clock = 0;
  name = $sformatf("lost_reset_open k=%0d", k);
  hw_reset();
  tick(2);
  lose_pairing();
  start_log.delete();

  // Clock of the retire of base, and the clock in which the idle sequencer sees dp_reset_i
  push_desc(base, 40, 0);
  fork
    begin
      tick(k);
      wr(AddrCtrl, 32'h1);
    end
    begin
      n = 0;
      while (n <= 40) begin
        if (retire_valid && retire_ready && retire_tag == 16'(base)) retire_cyc = int'(cyc);
        if (dp_reset && !flush_busy) begin
          reset_cyc = int'(cyc);
          break;
        end
        tick();
        n++;
      end
    end
  join
  if (reset_cyc < 0) begin
    fail($sformatf("%s: datapath reset never reached the sequencer", name));
    return;
  end
  if (!accept_cyc.exists(base) || accept_cyc[base] > reset_cyc)
    fail($sformatf("%s: first descriptor not taken by the reset clock", name));
  same_clock = retire_cyc == reset_cyc;
  if (k == 0) begin
    expect_eq($sformatf("%s: retires before the flush", name), retire_log.size(), 0);
  end else begin
    if (retire_cyc < 0)
      fail($sformatf("%s: first descriptor not retired by the reset clock", name));
    expect_eq($sformatf("%s: retires before the flush", name), retire_log.size(), 1);
  end

  wait_cycles_until(100, flush, "flush pulse");
  tick(10);
  expect_eq($sformatf("%s: pairing restored", name), pair_lost, 0);
  rd_expect(AddrStatus, 32'h0, 32'hC);
  expect_eq($sformatf("%s: retires after the flush", name), retire_log.size(), 1);
  if (retire_log.size() != 0)
    expect_eq($sformatf("%s: first descriptor retire", name), retire_log[0],
              (DescLate << 16) | base);

  // Reads that start after the reset, each with its own descriptors
  wr(16'h0118, {16'd256, 16'd64});
  run_read('{base + 1}, '{40});
  run_read('{base + 2, base + 3, base + 4}, '{40, 40, 40});
  wait_idle();
  expect_eq($sformatf("%s: retires at the end", name), retire_log.size(), 1);
  expect_eq($sformatf("%s: starts after the reset", name), start_log.size(), 4);
  check_records('{rec(base, k == 0 ? DescLate : DescLate | Flushed), rec(base + 1), rec(base + 2),
                  rec(base + 3), rec(base + 4)}, name);
endtask

// Datapath reset swept from the clock the descriptor is taken (k=0) to five clocks after its
// retire. Exactly one offset must put the reset in the retire clock.
task automatic test_lost_reset_open();
  bit same_clock;
  int hits = 0;
  for (int k = 0; k <= 6; k++) begin
    run_lost_reset_open(k, same_clock);
    if (same_clock) begin
      hits++;
      $display("lost_reset_open: reset in the retire clock of the first descriptor at k=%0d", k);
    end
  end
  if (hits != 1)
    fail($sformatf("lost_reset_open: reset in the retire clock for %0d offsets", hits));
endtask

// Descriptors taken while pairing is given up and still queued at the reset that ends it, because
// the front end holds its retire. They are retired after the flush by the given-up rule, and the
// read of the last of them ends there. With owed set, a read whose gate rose before the reset owes
// nothing, and one whose gate rises during the flush owes a descriptor.
// Tags: base (a half-retired read, with half_read), base+1 to base+4 (the queued descriptors),
// base+8 (the owed read) and base+9 (the next read).
task automatic run_lost_reset_queued(input string name, input int base, input bit half_read,
                                     input bit queued_last[$], input int queued_status[$],
                                     input bit owed);
  int n;
  int retired = half_read ? 1 : 0;
  exp_rec_t want[$];

  hw_reset();
  tick(2);
  lose_pairing();
  start_log.delete();

  if (half_read) begin
    push_desc(base, 40, 0);
    n = 0;
    while (retire_log.size() < 1 && n < 20) begin
      tick();
      n++;
    end
    tick(20);
    want.push_back(rec(base, DescLate));
  end

  // Queued behind a held retire
  retire_hold = 1;
  foreach (queued_last[i]) push_desc(base + 1 + i, 40, queued_last[i]);
  n = 0;
  while (!accept_cyc.exists(base + queued_last.size()) && n < 40) begin
    tick();
    n++;
  end
  tick(2);
  expect_eq($sformatf("%s: queued descriptors taken", name),
            accept_cyc.exists(base + queued_last.size()), 1);
  expect_eq($sformatf("%s: retires before the reset", name), retire_log.size(), retired);
  if (owed) begin
    read_gate = 1;
    tick(5);
  end

  // The flush waits 200 clocks for its acknowledge, and the retire is released at the request
  ack_delay = 200;
  wr(AddrCtrl, 32'h1);
  wait_cycles_until(10, flush_req, "flush request");
  expect_eq($sformatf("%s: pairing restored with the request", name), pair_lost, 0);
  retire_hold = 0;
  if (owed) begin
    tick(20);
    read_gate = 0;
    tick(5);
    read_gate = 1;
    tick(20);
    read_gate = 0;
    expect_eq($sformatf("%s: flush still requested", name), flush_req, 1);
  end
  wait_cycles_until(300, flush, "flush pulse");
  ack_delay = 3;
  expect_eq($sformatf("%s: retires during the flush", name), retire_log.size(), retired);
  tick(20);
  rd_expect(AddrStatus, 32'h0, 32'hC);

  // Queued descriptors first, by the given-up rule
  expect_eq($sformatf("%s: retires after the flush", name), retire_log.size(),
            retired + queued_status.size());
  foreach (queued_status[i]) begin
    if (retired + i < retire_log.size())
      expect_eq($sformatf("%s: retire of queued %0d", name, i), retire_log[retired+i],
                (queued_status[i] << 16) | (base + 1 + i));
    want.push_back(rec(base + 1 + i, queued_status[i]));
  end
  retired += queued_status.size();

  // Owed descriptor, then a read that pairs
  wr(16'h0118, {16'd256, 16'd64});
  if (owed) begin
    push_desc(base + 8, 40, 1);
    tick(10);
    expect_eq($sformatf("%s: owed descriptor retired", name), retire_log.size(), retired + 1);
    if (retire_log.size() > retired)
      expect_eq($sformatf("%s: owed descriptor retire", name), retire_log[retired],
                (DescLate << 16) | (base + 8));
    retired++;
    want.push_back(rec(base + 8, DescLate));
  end
  run_read('{base + 9}, '{40});
  wait_idle();
  expect_eq($sformatf("%s: retires at the end", name), retire_log.size(), retired);
  expect_eq($sformatf("%s: starts after the reset", name), start_log.size(), 1);
  want.push_back(rec(base + 9));
  check_records(want, name);
endtask

task automatic test_lost_reset_queued();
  run_lost_reset_queued("rest queued", 900, 1, '{1}, '{Abandoned}, 0);
  run_lost_reset_queued("first queued", 920, 0, '{1}, '{DescLate}, 0);
  run_lost_reset_queued("four queued, owed", 940, 1, '{1, 0, 1, 0},
                        '{Abandoned, DescLate, Abandoned, DescLate}, 1);
endtask

// The gate of the 256th late sector falls in clock j, and the reset write has its setup phase in
// clock 2, both counted from the same negedge. Pairing given up in the setup clock or later is not
// ended by that reset, so it stays given up after the flush until a second reset.
// Tags: base (a descriptor retired while still given up) and base+1 (the read that pairs).
task automatic run_lost_late_write(input int j, output bit same_clock);
  int base = 960 + 2 * j;
  string name;
  int lost_cyc = -1;
  int reset_cyc = -1;
  int n;
  bit ended;
  exp_rec_t want[$];

  same_clock = 0;
  name = $sformatf("lost_late_write j=%0d", j);
  hw_reset();
  tick(2);
  wr(16'h0118, {16'd0, 16'd64});
  for (int r = 0; r < 255; r++) begin
    read_gate = 1;
    tick(24);
    read_gate = 0;
    tick(2);
  end
  expect_eq($sformatf("%s: owed descriptors at the limit", name), u_sequencer.late_q, 255);

  // The last read waits for its descriptor until its gate falls
  wr(16'h0118, {16'd4000, 16'd64});
  read_gate = 1;
  wait_cycles_until(10, sec_start, "last late read start");
  tick(5);
  expect_eq($sformatf("%s: pairing kept before the fall", name), pair_lost, 0);

  // Clock in which pair_lost_o first reads high, and the clock in which the idle sequencer sees
  // dp_reset_i, one after the setup phase
  fork
    begin
      tick(2);
      wr(AddrCtrl, 32'h1);
    end
    begin
      tick(j);
      read_gate = 0;
    end
    begin
      n = 0;
      while (n <= 40 && (lost_cyc < 0 || reset_cyc < 0)) begin
        if (pair_lost && lost_cyc < 0) lost_cyc = int'(cyc);
        if (dp_reset && !flush_busy) reset_cyc = int'(cyc);
        tick();
        n++;
      end
    end
  join
  if (lost_cyc < 0 || reset_cyc < 0) begin
    fail($sformatf("%s: pairing never given up or reset never seen", name));
    return;
  end

  // Given up by the setup clock when pair_lost_o was high before the reset clock
  ended = lost_cyc < reset_cyc;
  same_clock = lost_cyc == reset_cyc;
  wait_cycles_until(100, flush, "flush pulse");
  tick(10);
  if (ended) begin
    expect_eq($sformatf("%s: pairing restored", name), pair_lost, 0);
    rd_expect(AddrStatus, 32'h0, 32'h8);
  end else begin
    expect_eq($sformatf("%s: pairing still given up", name), pair_lost, 1);
    rd_expect(AddrStatus, 32'h8, 32'h8);

    // Still retired, and no sector starts
    start_log.delete();
    push_desc(base, 40, 1);
    tick(3);
    read_gate = 1;
    tick(40);
    read_gate = 0;
    expect_eq($sformatf("%s: retired while given up", name), retire_log.size(), 1);
    if (retire_log.size() != 0)
      expect_eq($sformatf("%s: retire", name), retire_log[0], (DescLate << 16) | base);
    expect_eq($sformatf("%s: no start while given up", name), start_log.size(), 0);
    want.push_back(rec(base, DescLate));
    wait_idle();

    // A second reset ends it
    wr(AddrCtrl, 32'h1);
    wait_cycles_until(100, flush, "second flush pulse");
    tick(10);
    expect_eq($sformatf("%s: pairing restored by the second reset", name), pair_lost, 0);
    rd_expect(AddrStatus, 32'h0, 32'h8);
  end

  wr(16'h0118, {16'd256, 16'd64});
  start_log.delete();
  run_read('{base + 1}, '{40});
  wait_idle();
  expect_eq($sformatf("%s: starts at the end", name), start_log.size(), 1);
  expect_eq($sformatf("%s: retires at the end", name), retire_log.size(), ended ? 0 : 1);
  want.push_back(rec(base + 1));
  check_records(want, name);
endtask

// Gate fall swept across the setup clock of the reset write. Exactly one offset must give up
// pairing in that clock.
task automatic test_lost_late_write();
  bit same_clock;
  int hits = 0;
  for (int j = 0; j <= 5; j++) begin
    run_lost_late_write(j, same_clock);
    if (same_clock) begin
      hits++;
      $display("lost_late_write: pairing given up in the setup clock at j=%0d", j);
    end
  end
  if (hits != 1)
    fail($sformatf("lost_late_write: pairing given up in the setup clock for %0d offsets", hits));
endtask

task automatic run_one(input string name, input string only);
  if (only != "" && only != name) return;
  hw_reset();
  accepted_tags.delete();
  flush_count = 0;
  $display("[%0d] test %s", cyc, name);
  case (name)
    "regs": test_regs();
    "tables": test_tables();
    "swap": test_swap();
    "queue_full": test_queue_full();
    "late": test_late();
    "past_last": test_past_last();
    "abandon": test_abandon();
    "edges": test_edges();
    "no_slot": test_no_slot();
    "min_sector": test_min_sector();
    "in_flight": test_in_flight();
    "stat_full": test_stat_full();
    "dp_reset": test_dp_reset();
    "dp_reset_idle": test_dp_reset_idle();
    "dp_reset_slots": test_dp_reset_slots();
    "dp_reset_late": test_dp_reset_late();
    "hw_reset": test_hw_reset();
    "counters": test_counters();
    "counter_hold": test_counter_hold();
    "random": test_random();
    "deadline": test_deadline();
    "pair_lost": test_pair_lost();
    "late_last_fall": test_late_last_fall();
    "kill_flush_fall": test_kill_flush_fall();
    "kill_fall_flush": test_kill_fall_flush();
    "fall_retire_last": test_fall_retire_last();
    "lost_reset_open": test_lost_reset_open();
    "lost_reset_queued": test_lost_reset_queued();
    "lost_late_write": test_lost_late_write();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

task automatic run_all(input string only);
  string names[] = '{
      "regs",
      "tables",
      "swap",
      "queue_full",
      "late",
      "past_last",
      "abandon",
      "edges",
      "no_slot",
      "min_sector",
      "in_flight",
      "stat_full",
      "dp_reset",
      "dp_reset_idle",
      "dp_reset_slots",
      "hw_reset",
      "counters",
      "counter_hold",
      "random",
      "deadline",
      "pair_lost",
      "dp_reset_late",
      "late_last_fall",
      "kill_flush_fall",
      "kill_fall_flush",
      "fall_retire_last",
      "lost_reset_open",
      "lost_reset_queued",
      "lost_late_write"
  };
  bit found = (only == "");
  foreach (names[i]) begin
    if (names[i] == only) found = 1;
    run_one(names[i], only);
  end
  if (!found) fail($sformatf("unknown test %s", only));
endtask
