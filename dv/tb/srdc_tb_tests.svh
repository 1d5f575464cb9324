// Test programs, included in srdc_tb_top

int next_tag = 'h100;
int default_bank = 0;
int mode_bank[3];
real default_snr = 30.0;
int freq_ppm;

function automatic void checker_setup();
  packet_check.check_bits = default_snr >= 25.0;
endfunction

function automatic sector_plan new_sector(int mode, int length);
  sector_plan sector = new();
  sector.tag = next_tag;
  next_tag = (next_tag + 1) % 65536;
  sector.mode = mode;
  sector.length = length;
  sector.bank_init = mode_bank[mode];
  sector.rate = (mode == ModeSrtr) ? 1.15 : 2.0;
  return sector;
endfunction

// One read of back-to-back sectors, the last one marked
function automatic read_plan new_read(int mode, int lengths[$]);
  read_plan read = new();
  foreach (lengths[i]) read.sectors.push_back(new_sector(mode, lengths[i]));
  read.sectors[$].last = 1;
  reads.push_back(read);
  return read;
endfunction

function automatic void mark_last(read_plan read);
  foreach (read.sectors[i]) read.sectors[i].last = 0;
  read.sectors[$].last = 1;
endfunction

task automatic run_reads();
  play_reads();
  fork
    follow_rates();
  join_none
  drain();
endtask

// Tests

task automatic test_smoke();
  checker_setup();
  void'(new_read(ModeDual, '{2000}));
  run_reads();
endtask

task automatic test_smoke_mode(int mode);
  checker_setup();
  void'(new_read(mode, '{3000}));
  void'(new_read(mode, '{1500, 2100}));
  run_reads();
endtask

task automatic test_back_to_back();
  checker_setup();
  void'(new_read(ModeDual, '{3000, 3000, 2048, 4100}));
  void'(new_read(ModeDual, '{1500, 2500}));
  run_reads();
endtask

// Segment ends at and around the sector's end
task automatic test_lengths();
  checker_setup();
  void'(new_read(ModeDual, '{1024, 2049, 1034, 2111, 1088, 3137}));
  void'(new_read(ModeDual, '{1}));
  void'(new_read(ModeDual, '{10}));
  void'(new_read(ModeDual, '{63}));
  void'(new_read(ModeDual, '{64}));
  void'(new_read(ModeDual, '{65}));
  void'(new_read(ModeDual, '{4096}));
  run_reads();
endtask

// Gate falls inside a body, then inside a tail, each followed by a clean read
task automatic test_gate_fall();
  read_plan read;
  checker_setup();
  read = new_read(ModeDual, '{3000, 2000});
  read.sectors[0].gate_fall_col = 1500;
  void'(new_read(ModeDual, '{2000}));
  read = new_read(ModeDual, '{4000});
  read.sectors[0].gate_fall_col = 2048 + 20;
  void'(new_read(ModeDual, '{2000}));
  read = new_read(ModeDual, '{1200});
  read.sectors[0].gate_fall_col = 1024 + 3;
  void'(new_read(ModeDual, '{1500}));
  run_reads();
endtask

// Long ready-low stretches that cover sector ends
task automatic test_ready_hold();
  read_plan read;
  packet_check.check_latency = 0;
  checker_setup();
  read = new_read(ModeDual, '{2500, 2500, 2500, 2500, 2500});
  play_reads();
  fork
    follow_rates();
  join_none
  for (int s = 0; s < 4; s++) begin
    wait_play_clock(read.sectors[s].end_clock - 300 + 200 * s);
    sink.hold_low = 1;
    repeat (600 + 400 * s) @(posedge clk);
    sink.hold_low = 0;
  end
  drain();
endtask

// Back-to-back short sectors at the minimum preamble
task automatic test_short_sectors();
  int lengths[$];
  checker_setup();
  repeat (12) lengths.push_back(1100);
  void'(new_read(ModeDual, lengths));
  run_reads();
endtask

// Sectors of the shortest extent that is guaranteed back to back, then one shorter
task automatic test_min_sectors();
  int lengths[$];
  repeat (12) lengths.push_back(717);
  lengths.push_back(200);
  repeat (4) lengths.push_back(717);
  void'(new_read(ModeDual, lengths));
  run_reads();
endtask

// First sync mark destroyed, and one between good sectors
task automatic test_sync_miss();
  read_plan read;
  checker_setup();
  read = new_read(ModeDual, '{2000, 2000, 1500});
  read.sectors[0].sync_destroyed = 1;
  read = new_read(ModeDual, '{1800, 1800, 1800});
  read.sectors[1].sync_destroyed = 1;
  run_reads();
endtask

// A read whose descriptor comes only after its gate fell, then ordinary reads
task automatic test_no_desc();
  read_plan read;
  checker_setup();
  read = new_read(ModeDual, '{1500});
  read.sectors[0].desc_delay = 2000000;
  void'(new_read(ModeDual, '{1500, 1500}));
  void'(new_read(ModeDual, '{2000}));
  play_reads();
  read.sectors[0].desc_delay = reads[0].fall_clock + 40 - read.sectors[0].start_clock;
  ctrl.pending[0].not_before = reads[0].fall_clock + 40;
  fork
    follow_rates();
  join_none
  drain();
endtask

// Descriptor late but inside the sync window
task automatic test_late_desc();
  read_plan read;
  checker_setup();
  read = new_read(ModeDual, '{2000, 2000});
  read.sectors[0].desc_delay = LateDescClocks;
  read = new_read(ModeDual, '{2000, 2000});
  read.sectors[1].desc_delay = LateDescClocks;
  run_reads();
endtask

// A table swap taken at every sector start, alternating two different tables. The old copy
// stays busy until the previous sector has left, so the sectors are long enough for that.
task automatic test_swap_every();
  read_plan read;
  int lengths[$];
  int swaps = 0;
  bit done;
  checker_setup();
  repeat (6) lengths.push_back(6000);
  read = new_read(ModeDual, lengths);
  play_reads();
  fork
    follow_rates();
  join_none
  for (int s = 0; s + 1 < read.sectors.size(); s++) begin
    wait_play_clock(read.sectors[s].start_clock + 30);
    load_shadow_entries((s % 2 == 0) ? bank_script_alt : bank_script, mode_bank[ModeDual],
                        read.sectors[s+1].start_clock, done);
    if (!done) continue;
    request_swap();
    swaps++;
  end
  drain();
  $display("swap_every: %0d swaps requested for %0d sector starts, %0d shadow writes refused",
           swaps, read.sectors.size() - 1, refused_writes);
  if (refused_writes == 0 || swaps < read.sectors.size() - 2) begin
    $error("swaps were not exercised on every sector");
    errors++;
  end
endtask

// Thermal asperity on a used reader, and one on the unused reader
task automatic test_asperity();
  read_plan  read;
  asperity_t asperity;
  read = new_read(ModeDual, '{3000});
  read = new_read(ModeConv, '{3000});
  plant.write_media(reads);
  plant.sample_media(reads);
  asperity.start_sample = 4 * reads[0].sectors[0].col_clock[980];
  asperity.length = 256;
  asperity.readers = 2'b01;
  plant.asperities.push_back(asperity);
  asperity.start_sample = 4 * reads[1].sectors[0].col_clock[1000];
  asperity.readers = 2'b10;
  plant.asperities.push_back(asperity);
  run_reads();

  // The burst on reader 0 covers about 210 columns
  if (packet_check.erased_columns[reads[0].sectors[0].tag] < 200) begin
    $error("only %0d erased columns under a 256-sample asperity",
           packet_check.erased_columns[reads[0].sectors[0].tag]);
    errors++;
  end
endtask

// Relock measure: block size, allowed distance, and the gap in an erased run that still counts
// as one run
localparam int RelockBlock = 64;
localparam int RelockColumns = 512;
localparam int RelockGap = 16;

// Dual-reader sectors decode at about 1.3% bit errors, and the blocks that follow an asperity
// push a sector to 2.1% on some seeds. We raise the sector limit to 3% in the asperity tests.
localparam int AsperityErrorLimit = 30000;

// Output bytes of both tracks per column, for the tags entered before the run
logic [15:0] captured[int][$];

task automatic capture_columns();
  forever begin
    @(posedge clk);
    if (rst_n && tvalid && tready && captured.exists(int'(tuser[15:0])))
      for (int i = 0; i < 4; i++)
      if (tkeep[2*i]) captured[int'(tuser[15:0])].push_back(tdata[16*i+:16]);
  end
endtask

// A conventional column carries track 0 only, so its flag is bit 6 alone
function automatic bit column_erased(sector_plan sector, int column);
  logic [15:0] pair = captured[sector.tag][column];
  return (sector.mode == ModeConv) ? pair[6] : pair[6] && pair[14];
endfunction

function automatic int column_errors(sector_plan sector, int column);
  logic [15:0] pair = captured[sector.tag][column];
  if (column_erased(sector, column)) return 0;
  return int'(pair[7] != sector.bits[column][0]) +
      ((sector.mode == ModeConv) ? 0 : int'(pair[15] != sector.bits[column][1]));
endfunction

function automatic int tracks_of(sector_plan sector);
  return (sector.mode == ModeConv) ? 1 : 2;
endfunction

function automatic asperity_t place_asperity(sector_plan sector, int column, int length,
                                             bit [1:0] readers);
  asperity_t asperity;
  asperity.start_sample = 4 * sector.col_clock[column];
  asperity.length = length;
  asperity.readers = readers;
  plant.asperities.push_back(asperity);
  return asperity;
endfunction

// Every column whose samples lie well inside the asperity must leave erased. The two clocks of
// margin cover the interpolator span and the phase of the recovered samples.
function automatic void check_covered(sector_plan sector, asperity_t asperity, output int first,
                                      output int last);
  int first_clock = asperity.start_sample / 4 + 2;
  int last_clock = (asperity.start_sample + asperity.length) / 4 - 2;
  int missed = 0;
  first = -1;
  last  = -2;
  foreach (sector.col_clock[c])
  if (sector.col_clock[c] >= first_clock && sector.col_clock[c] <= last_clock) begin
    if (first < 0) first = c;
    last = c;
  end
  if (first < 0 || captured[sector.tag].size() <= last) begin
    $error("tag %0d: asperity at sample %0d has no complete column in the output", sector.tag,
           asperity.start_sample);
    errors++;
    return;
  end
  for (int c = first; c <= last; c++) missed += !column_erased(sector, c);
  if (missed != 0) begin
    $error("tag %0d: %0d of columns %0d to %0d under the asperity are not erased", sector.tag,
           missed, first, last);
    errors++;
  end
endfunction

// Asperities over the 128-column overlaps around columns 1024 and 2048, on one or both readers.
// The erased columns fall in the tail of one engine and the warm-up of the next.
task automatic test_asperity_overlap();
  read_plan  read;
  asperity_t placed[$];
  int        owner [$];
  int        first;
  int        last;
  checker_setup();
  packet_check.bit_error_limit_ppm[ModeDual] = AsperityErrorLimit;
  read = new_read(ModeDual, '{3200, 3200, 3200});
  plant.write_media(reads);
  plant.sample_media(reads);

  // Centred on column 1024, all of the overlap erased
  placed.push_back(place_asperity(read.sectors[0], 917, 256, 2'b11));
  owner.push_back(0);

  // Warm-up and tail partly erased, each reader on its own
  placed.push_back(place_asperity(read.sectors[1], 1000, 256, 2'b10));
  owner.push_back(1);
  placed.push_back(place_asperity(read.sectors[1], 2030, 64, 2'b01));
  owner.push_back(1);

  // Ends inside the warm-up, and starts inside the tail of segment 1
  placed.push_back(place_asperity(read.sectors[2], 790, 256, 2'b01));
  owner.push_back(2);
  placed.push_back(place_asperity(read.sectors[2], 2070, 64, 2'b11));
  owner.push_back(2);

  foreach (read.sectors[s]) captured[read.sectors[s].tag] = {};
  fork
    capture_columns();
  join_none
  run_reads();

  foreach (placed[a]) begin
    check_covered(read.sectors[owner[a]], placed[a], first, last);
    $display("asperity_overlap: tag %0d, %0d samples, columns %0d to %0d erased",
             read.sectors[owner[a]].tag, placed[a].length, first, last);
  end
endtask

// Bit errors of the detected tracks in one block, erased columns left out
function automatic int block_errors(sector_plan sector, int first, int size = RelockBlock);
  int count = 0;
  for (int c = first; c < first + size; c++) count += column_errors(sector, c);
  return count;
endfunction

// Clean error statistics of 64-column blocks from the bit-exact chain on the same plant, by mode:
// mean and variance of the errors per block, and the block bound
real relock_mean[3];
real relock_variance[3];
int relock_bound[3];
`include "srdc_tb_relock_levels.svh"

// One-sided normal quantile of the run bound (99.9%)
localparam real RunQuantile = 3.09;

function automatic real run_bound(sector_plan sector, int blocks, real mean);
  return real'(blocks) * mean + RunQuantile * $sqrt(real'(blocks) * relock_variance[sector.mode]);
endfunction

// Relock column among the blocks from column first on, or -1. Scanning back from the sector end,
// it keeps the earliest start from which every complete block keeps to the block bound and all of
// them together keep to the run bound. With a decode of the same samples without the asperity, a
// block over the bound still counts when the same block of that decode is at the bound or over
// it, and the run bound takes that decode's mean where it is above the clean level. The error
// totals of both decodes over the blocks come back as well.
function automatic int relock_column(sector_plan sector, sector_plan replay, int first,
                                     output int total, output int replay_total,
                                     output int blocks);
  int starts[$];
  int counts[$];
  int replay_counts[$];
  int relock = -1;
  bit all_inside = 1;
  total = 0;
  replay_total = 0;
  blocks = 0;
  for (int b = first; b + RelockBlock <= sector.length; b += RelockBlock) begin
    starts.push_back(b);
    counts.push_back(block_errors(sector, b));
    replay_counts.push_back((replay == null) ? 0 : block_errors(replay, b));
  end
  for (int i = starts.size() - 1; i >= 0; i--) begin
    real mean;
    total += counts[i];
    replay_total += replay_counts[i];
    blocks++;
    all_inside &= counts[i] <= relock_bound[sector.mode] ||
        (replay != null && replay_counts[i] >= relock_bound[sector.mode]);
    mean = relock_mean[sector.mode];
    if (real'(replay_total) > mean * real'(blocks)) mean = real'(replay_total) / real'(blocks);
    if (all_inside && real'(total) <= run_bound(sector, blocks, mean)) relock = starts[i];
  end
  return relock;
endfunction

// Erased run around columns first to last, where a gap of fewer than RelockGap clean columns
// does not end the run
function automatic void erased_run(sector_plan sector, int first, int last, output int run_first,
                                   output int run_last);
  run_first = first;
  run_last  = last;
  for (int c = first - 1; c >= 0 && c >= run_first - RelockGap; c--)
  if (column_erased(sector, c)) run_first = c;
  for (int c = last + 1; c < sector.length && c <= run_last + RelockGap; c++)
  if (column_erased(sector, c)) run_last = c;
endfunction

// Relock distance after one asperity, with blocks of 64 columns from the first column after the
// erased run. These tests make no decode without the asperity.
function automatic void measure_relock(sector_plan sector, asperity_t asperity, int fd);
  int first;
  int last;
  int erased_first;
  int erased_last;
  int relock;
  int total;
  int replay_total;
  int blocks;
  check_covered(sector, asperity, first, last);
  if (first < 0 || captured[sector.tag].size() != sector.length) begin
    $error("tag %0d: %0d of %0d columns captured", sector.tag, captured[sector.tag].size(),
           sector.length);
    errors++;
    return;
  end

  erased_run(sector, first, last, erased_first, erased_last);

  for (int b = 0; b + RelockBlock <= sector.length; b += RelockBlock) begin
    int count = block_errors(sector, b);
    $fwrite(fd, "tag %0d mode %0d column %0d errors %0d\n", sector.tag, sector.mode, b, count);
  end
  relock = relock_column(sector, null, erased_last + 1, total, replay_total, blocks);
  $display(
      "asperity_relock: tag %0d mode %0d, %0d samples, columns %0d to %0d erased, relocks at column %0d, %0d after the run",
      sector.tag, sector.mode, asperity.length, erased_first, erased_last, relock,
      relock - erased_last - 1);
  if (relock < 0 || relock - erased_last - 1 > RelockColumns) begin
    $error("tag %0d: no relock within %0d columns of a %0d-sample asperity", sector.tag,
           RelockColumns, asperity.length);
    errors++;
  end
endfunction

// Relock after asperities of 64 and 256 samples on both readers, then on one. The asperity sits
// past the middle of the sector so that the reference blocks outnumber the checked ones.
task automatic test_asperity_relock();
  read_plan        read;
  asperity_t       placed [4];
  int              lengths[4] = '{64, 256, 64, 256};
  bit        [1:0] readers[4] = '{2'b11, 2'b11, 2'b10, 2'b01};
  int              fd;
  checker_setup();
  packet_check.bit_error_limit_ppm[ModeDual] = AsperityErrorLimit;
  relock_mean[ModeDual] = RelockHeldMean30;
  relock_variance[ModeDual] = RelockHeldVariance30;
  relock_bound[ModeDual] = RelockHeldBound30;
  read = new_read(ModeDual, '{4000, 4000, 4000, 4000});
  plant.write_media(reads);
  plant.sample_media(reads);
  foreach (lengths[s]) placed[s] = place_asperity(read.sectors[s], 2300, lengths[s], readers[s]);
  foreach (read.sectors[s]) captured[read.sectors[s].tag] = {};
  fork
    capture_columns();
  join_none
  run_reads();
  fd = $fopen({out_dir, "/relock.txt"}, "w");
  foreach (placed[s]) measure_relock(read.sectors[s], placed[s], fd);
  $fclose(fd);
endtask

// Relock in one mode at the plant's SNR and 0.1% frequency offset: mid-sector asperities of 64 and
// 256 samples on both readers, and 256 samples that start at column 0, right after the mark
task automatic test_asperity_relock_all();
  read_plan  read;
  asperity_t placed          [3];
  int        lengths         [3] = '{64, 256, 256};
  int        columns         [3] = '{1600, 1600, 0};
  int        mode = ModeDual;
  int        fd;
  void'($value$plusargs("mode=%d", mode));
  packet_check.check_bits = 0;
  if (freq_ppm == 0) plant.freq_offset = 0.001;
  relock_mean = RelockHeldMean18;
  relock_variance = RelockHeldVariance18;
  relock_bound = RelockHeldBound18;
  read = new_read(mode, '{6144, 6144, 6144});
  plant.write_media(reads);
  plant.sample_media(reads);
  foreach (lengths[s]) begin
    placed[s] = place_asperity(read.sectors[s], columns[s], lengths[s], 2'b11);
    captured[read.sectors[s].tag] = {};
  end
  fork
    capture_columns();
  join_none
  run_reads();
  fd = $fopen({out_dir, "/relock.txt"}, "w");
  foreach (placed[s]) measure_relock(read.sectors[s], placed[s], fd);
  $fclose(fd);
endtask

// Bounds of a 32,768-column sector in lock, from the float model on the testbench plant at 30 dB
// and 0.1% frequency offset: errors per sector and per 1024-column block, indexed by mode
localparam int HoldBlock = 1024;
localparam int HoldSectorLimit[3] = '{1492, 3547, 761};
localparam int HoldBlockLimit[3] = '{148, 191, 81};

// One long sector at a frequency offset, every block of it held to the float model's bound
task automatic test_lock_hold();
  read_plan   read;
  sector_plan sector;
  int         mode = ModeDual;
  int         total = 0;
  int         worst = 0;
  int         worst_column = 0;
  void'($value$plusargs("mode=%d", mode));
  packet_check.check_bits = 0;
  if (freq_ppm == 0) plant.freq_offset = 0.001;
  read = new_read(mode, '{32768});
  sector = read.sectors[0];
  captured[sector.tag] = {};
  fork
    capture_columns();
  join_none
  run_reads();
  if (captured[sector.tag].size() != sector.length) begin
    $error("tag %0d: %0d of %0d columns captured", sector.tag, captured[sector.tag].size(),
           sector.length);
    errors++;
    return;
  end

  for (int b = 0; b + HoldBlock <= sector.length; b += HoldBlock) begin
    int count = block_errors(sector, b, HoldBlock);
    total += count;
    if (count > worst) begin
      worst = count;
      worst_column = b;
    end
  end
  $display(
      "lock_hold: mode %0d, %0d ppm, %0d bit errors in %0d bits (limit %0d), worst block at column %0d has %0d (limit %0d)",
      mode, int'(plant.freq_offset * 1.0e6), total, sector.length * tracks_of(sector),
      HoldSectorLimit[mode], worst_column, worst, HoldBlockLimit[mode]);
  if (total > HoldSectorLimit[mode] || worst > HoldBlockLimit[mode]) begin
    $error("tag %0d mode %0d lost lock: %0d errors in the sector, %0d in the block at column %0d",
           sector.tag, mode, total, worst, worst_column);
    errors++;
  end
endtask

// Holds back the descriptors of a read until release_read
function automatic void hold_read(read_plan read);
  foreach (ctrl.pending[i])
  foreach (read.sectors[s])
  if (ctrl.pending[i].sector == read.sectors[s]) ctrl.pending[i].not_before = 1 << 30;
endfunction

function automatic void release_read(read_plan read);
  foreach (ctrl.pending[i])
  foreach (read.sectors[s])
  if (ctrl.pending[i].sector == read.sectors[s]) ctrl.pending[i].not_before = 0;
endfunction

// Hardware reset in mid-traffic, with a descriptor and an APB read in its first clock
task automatic test_hw_reset();
  read_plan first_read;
  read_plan second_read;
  logic [31:0] value;
  int reset_clocks;
  checker_setup();
  first_read = new_read(ModeDual, '{3000, 3000, 3000});
  second_read = new_read(ModeDual, '{2000, 2000});
  second_read.gap_cols = 12000;
  play_reads();
  hold_read(second_read);
  wait_play_clock(first_read.sectors[2].start_clock + 300);

  // The reset covers the gate fall, so no sector is cut by the release
  reset_clocks = first_read.fall_clock + 10 - play_clock;
  #(HalfPeriod / 3);
  rst_n = 0;
  ctrl.pending.delete();
  ctrl.plan_read(second_read);
  repeat (reset_clocks - 1) @(negedge clk);
  if (!desc_valid) begin
    $error("no descriptor presented during the reset");
    errors++;
  end
  fork
    apb.read(RegId, value, apb_error);
    begin
      @(negedge clk);
      ctrl.accepted.items.delete();
      packet_check.restart();
      rst_n = 1;
      open_dumps();
    end
  join
  if (apb_error || value !== IdValue) begin
    $error("ID read in the first clock after reset: PSLVERR %0b data 0x%08x", apb_error, value);
    errors++;
  end
  if (ctrl.accepted.items.size() == 0 || ctrl.accepted.items[0] != second_read.sectors[0]) begin
    $error("descriptor held through the reset not taken in the first clocks after it");
    errors++;
  end
  setup_registers();
  drain();
endtask

// Datapath reset while the first sector leaves and the second is on the media, with a
// descriptor and an APB read as soon as it ends
task automatic test_dp_reset();
  read_plan first_read;
  read_plan second_read;
  logic [31:0] value;
  logic [31:0] status;
  int accepted_before;
  int open_tag;
  int media_tag;
  int queued_tag;
  checker_setup();
  packet_check.check_latency = 0;
  first_read = new_read(ModeDual, '{3000, 3000, 3000});
  second_read = new_read(ModeDual, '{2000, 2000});
  second_read.gap_cols = 3000;
  open_tag = first_read.sectors[0].tag;
  media_tag = first_read.sectors[1].tag;
  queued_tag = first_read.sectors[2].tag;
  play_reads();
  hold_read(second_read);
  fork
    follow_rates();
  join_none
  wait_play_clock(first_read.sectors[1].start_clock + 700);
  apb.write_ok(RegCtrl, CtrlDpReset);
  accepted_before = ctrl.accepted.items.size();
  packet_check.skip_limit = accepted_before;
  release_read(second_read);
  apb.read_ok(RegCtrl, value);
  if ((value & CtrlDpReset) == 0) begin
    $error("CTRL reads 0x%08x right after the datapath reset was written", value);
    errors++;
  end

  // Poll until the flush is over, then read again at once
  status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < second_read.rise_clock)
    apb.read_ok(RegStatus, status);
  apb.read_ok(RegId, value);
  if (value !== IdValue) begin
    $error("ID read after the datapath reset gave 0x%08x", value);
    errors++;
  end
  if ((status & StatusFlushBusy) != 0) begin
    $error("datapath reset still busy at the next read");
    errors++;
  end
  apb.read_ok(RegCtrl, value);
  if ((value & CtrlDpReset) != 0) begin
    $error("CTRL reads 0x%08x after FLUSH_BUSY fell", value);
    errors++;
  end
  apb.read_ok(RegIntStatus, value);
  if ((value & IntFlushDone) == 0) begin
    $error("INT_STATUS 0x%08x after the datapath reset, FLUSH_DONE clear", value);
    errors++;
  end
  apb.write_ok(RegIntStatus, IntFlushDone);
  $display("datapath reset: %0d descriptors taken by the end of the flush",
           ctrl.accepted.items.size() - accepted_before);
  read_records();
  drain();
  read_records();

  // One record per descriptor, and the outcome the timing of this test sets up
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
  if ((packet_check.closing_status(open_tag) & SectorTruncated) == 0) begin
    $error("tag %0d was leaving at the reset and its packet was not closed TRUNCATED", open_tag);
    errors++;
  end
  if (!packet_check.flushed.exists(media_tag)) begin
    $error("tag %0d was on the media at the reset and has no FLUSHED record", media_tag);
    errors++;
  end
  if (packet_check.closing_status(queued_tag) != SectorAbandoned) begin
    $error("tag %0d was queued at the reset and was not retired ABANDONED", queued_tag);
    errors++;
  end
endtask

// Datapath reset while the first sector of a read still waits for its descriptor
task automatic test_dp_reset_late();
  read_plan first_read;
  read_plan second_read;
  logic [31:0] status;
  int late_tag;
  int rest_tag;
  checker_setup();
  first_read = new_read(ModeDual, '{2000, 2000});
  second_read = new_read(ModeDual, '{2000});
  second_read.gap_cols = 3000;
  late_tag = first_read.sectors[0].tag;
  rest_tag = first_read.sectors[1].tag;
  play_reads();
  hold_read(first_read);
  hold_read(second_read);
  fork
    follow_rates();
  join_none
  wait_play_clock(first_read.sectors[0].start_clock + 100);
  apb.write_ok(RegCtrl, CtrlDpReset);
  packet_check.skip_limit = ctrl.accepted.items.size();
  status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < second_read.rise_clock)
    apb.read_ok(RegStatus, status);
  if ((status & StatusFlushBusy) != 0) begin
    $error("datapath reset still busy at the next read");
    errors++;
  end
  release_read(first_read);
  release_read(second_read);
  read_records();
  drain();
  read_records();

  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
  if (packet_check.closing_status(late_tag) != SectorDescLate) begin
    $error("tag %0d waited for its descriptor at the reset and was not retired DESC_LATE",
           late_tag);
    errors++;
  end
  if (packet_check.closing_status(rest_tag) != SectorAbandoned) begin
    $error("tag %0d is the rest of the reset read and was not retired ABANDONED", rest_tag);
    errors++;
  end
endtask

// A half-column phase jump in the middle of the second of three sectors. The jumped sector
// decodes one column off after a slip, so its bits are not checked, but its status record must
// count the slip and the others none.
task automatic test_slip();
  read_plan read;
  checker_setup();
  packet_check.check_bits = 0;
  read = new_read(ModeDual, '{4096, 4096, 4096});
  plant.write_media(reads);
  plant.jump_col  = read.sectors[1].data_col + 2048;
  plant.jump_cols = 0.55;
  run_reads();
  read_records();
  foreach (read.sectors[s]) begin
    int tag = read.sectors[s].tag;
    if (!record_slips.exists(tag)) begin
      $error("no status record for tag %0d", tag);
      errors++;
    end else if (s == 1 ? record_slips[tag] < 1 : record_slips[tag] != 0) begin
      $error("tag %0d counts %0d loop slips", tag, record_slips[tag]);
      errors++;
    end
  end
endtask

// Tags of every packet that leaves, in order
int left_tags[$];

task automatic log_packets();
  forever begin
    @(posedge clk);
    if (rst_n && tvalid && tready && tlast) left_tags.push_back(int'(tuser[15:0]));
  end
endtask

// The output FIFO reserve must always hold a place for a closing beat
int close_waits;

task automatic watch_reserve();
  forever begin
    @(posedge clk);
    if (rst_n && !dut.u_detector.close_ready) close_waits++;
  end
endtask

// Keeps the status FIFO empty while the output drains
bit polling;

task automatic poll_records();
  polling = 1;
  while (polling) begin
    read_records();
    repeat (4) @(posedge clk);
  end
endtask

function automatic void expect_status(int tag, int status);
  if (packet_check.closing_status(tag) != status) begin
    $error("tag %0d closed with status 0x%02x, expected 0x%02x", tag,
           packet_check.closing_status(tag), status);
    errors++;
  end
endfunction

// Slotless empty sectors pile up behind an output held not ready. Eight sectors hold every slot
// and overfill the output FIFO's data area, so that the closing beats land in its reserve. Four
// more start without a slot, and a 40-sector read whose gate falls in its first sector leaves
// 39 retired descriptors. Then a read whose descriptors wait behind the closed descriptor port
// turns DESC_LATE. Once 32 sectors are in flight the retire path and the port wait.
task automatic test_empty_flood();
  read_plan slot_read;
  read_plan no_slot_read;
  read_plan cut_read;
  read_plan late_read;
  int lengths[$];
  int expected_tags[$];
  logic [31:0] value;
  packet_check.check_latency = 0;
  checker_setup();

  // The error-rate limit is meant for long sectors, and the model checks every bit of these
  packet_check.check_bits = 0;
  repeat (8) lengths.push_back(200);
  slot_read = new_read(ModeDual, lengths);
  no_slot_read = new_read(ModeDual, '{100, 100, 100, 100});
  lengths.delete();
  repeat (40) lengths.push_back(400);
  cut_read = new_read(ModeDual, lengths);
  cut_read.sectors[0].gate_fall_col = 200;
  late_read = new_read(ModeDual, '{300, 300, 300});
  foreach (reads[r])
    foreach (reads[r].sectors[s]) expected_tags.push_back(reads[r].sectors[s].tag);
  sink.hold_low = 1;
  fork
    log_packets();
    watch_reserve();
  join_none
  play_reads();
  fork
    follow_rates();
  join_none
  wait_play_clock(late_read.fall_clock + 200);
  $display("empty_flood: %0d descriptors taken, %0d packets out with the output held",
           ctrl.accepted.items.size(), left_tags.size());
  if (desc_ready || ctrl.accepted.items.size() > MaxInFlight || left_tags.size() != 0) begin
    $error("descriptor port open or packets out while the output is held");
    errors++;
  end

  // Slow release, so that the records can be read as the packets leave
  sink.drop_pct = 97;
  sink.hold_low = 0;
  fork
    poll_records();
  join_none
  drain();
  polling = 0;
  repeat (200) @(posedge clk);
  read_records();

  if (left_tags != expected_tags) begin
    $error("packet order differs from the descriptor order: %0d packets for %0d tags",
           left_tags.size(), expected_tags.size());
    errors++;
  end
  foreach (slot_read.sectors[s]) begin
    int status = packet_check.closing_status(slot_read.sectors[s].tag);
    if (status != 0 && status != SectorOverflow) begin
      $error("tag %0d closed with status 0x%02x", slot_read.sectors[s].tag, status);
      errors++;
    end
  end
  if (packet_check.closing_status(slot_read.sectors[7].tag) != SectorOverflow) begin
    $error("the output FIFO never overflowed, so the reserve was not exercised");
    errors++;
  end
  foreach (no_slot_read.sectors[s]) expect_status(no_slot_read.sectors[s].tag, SectorNoSlot);
  expect_status(cut_read.sectors[0].tag, SectorNoSlot | SectorTruncated);
  for (int s = 1; s < cut_read.sectors.size(); s++)
    expect_status(cut_read.sectors[s].tag, SectorAbandoned);
  expect_status(late_read.sectors[0].tag, SectorDescLate);
  for (int s = 1; s < late_read.sectors.size(); s++)
    expect_status(late_read.sectors[s].tag, SectorAbandoned);
  if (packet_check.records != expected_tags.size()) begin
    $error("%0d status records for %0d sectors", packet_check.records, expected_tags.size());
    errors++;
  end
  apb.read_ok(RegCntStatLost, value);
  if (value != 0) begin
    $error("%0d status records lost", value);
    errors++;
  end
  if (close_waits != 0) begin
    $error("the reassembly waited %0d clocks for a closing-beat place", close_waits);
    errors++;
  end
endtask

// A datapath reset while the packet at the port has already overflowed keeps OVERFLOW beside
// TRUNCATED. A clean read follows once the reset is over.
task automatic test_dp_reset_overflow();
  read_plan first_read;
  read_plan second_read;
  logic [31:0] status;
  int cut_tag;
  checker_setup();
  packet_check.check_latency = 0;
  first_read = new_read(ModeDual, '{3000});
  second_read = new_read(ModeDual, '{2000});
  second_read.gap_cols = 16000;
  cut_tag = first_read.sectors[0].tag;
  play_reads();
  fork
    follow_rates();
  join_none

  // Let a few beats out, then stall until the FIFO has dropped the rest
  while (packet_check.beat_in_packet < 4) @(posedge clk);
  sink.hold_low = 1;
  wait_play_clock(first_read.sectors[0].col_clock[2400] + 1200);
  apb.write_ok(RegCtrl, CtrlDpReset);
  packet_check.skip_limit = ctrl.accepted.items.size();
  sink.hold_low = 0;
  status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < second_read.rise_clock)
    apb.read_ok(RegStatus, status);
  if ((status & StatusFlushBusy) != 0) begin
    $error("datapath reset still busy at the next read");
    errors++;
  end
  read_records();
  drain();
  read_records();

  expect_status(cut_tag, SectorTruncated | SectorOverflow);
  expect_status(second_read.sectors[0].tag, 0);
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
endtask

// More sectors than the status FIFO holds, with no record read, so that the last ones are
// dropped. CNT_STAT_LOST must keep its count through reads, other writes and a refused write
// of its own, and clear only on a write of its own.
localparam int HoldSectors = 20;

task automatic expect_lost_count(string after, logic [31:0] expected);
  logic [31:0] value;
  apb.read_ok(RegCntStatLost, value);
  if (value !== expected) begin
    $error("CNT_STAT_LOST reads %0d after %s, expected %0d", value, after, expected);
    errors++;
  end
endtask

task automatic test_counter_hold();
  read_plan read;
  int lengths[$];
  int lost = HoldSectors - StatFifoDepth;
  logic [31:0] value;
  bit refused;
  checker_setup();
  repeat (HoldSectors) lengths.push_back(1100);
  read = new_read(ModeDual, lengths);
  run_reads();

  // Full FIFO and lost records
  apb.read_ok(RegStatus, value);
  if (value[StatusLevelLsb+:5] != StatFifoDepth || (value & StatusStatLost) == 0) begin
    $error("STATUS 0x%08x after %0d sectors with no record read", value, HoldSectors);
    errors++;
  end
  apb.read_ok(RegIntStatus, value);
  if ((value & IntLost) == 0) begin
    $error("INT_STATUS 0x%08x has no LOST after %0d lost records", value, lost);
    errors++;
  end
  expect_lost_count("the read", lost);
  expect_lost_count("a read of its own", lost);

  // Interrupt registers
  apb.write_ok(RegIntEnable, IntLost);
  if (!irq) begin
    $error("irq_o low with INT_STATUS.LOST set and enabled");
    errors++;
  end
  expect_lost_count("an INT_ENABLE write", lost);
  apb.write_ok(RegIntStatus, IntLost);
  apb.read_ok(RegIntStatus, value);
  if ((value & IntLost) != 0 || irq) begin
    $error("INT_STATUS 0x%08x, irq_o %0b after clearing LOST", value, irq);
    errors++;
  end
  expect_lost_count("clearing INT_STATUS.LOST", lost);
  apb.write_ok(RegIntEnable, 0);
  expect_lost_count("restoring INT_ENABLE", lost);
  apb.write_ok(RegStatus, StatusStatLost);
  apb.read_ok(RegStatus, value);
  if ((value & StatusStatLost) != 0) begin
    $error("STATUS 0x%08x after clearing STAT_LOST", value);
    errors++;
  end
  expect_lost_count("clearing STATUS.STAT_LOST", lost);

  // Another counter
  apb.write_ok(RegCntOvfCols, 32'hffff_ffff);
  apb.read_ok(RegCntOvfCols, value);
  if (value != 0) begin
    $error("CNT_OVF_COLS reads %0d after its clearing write", value);
    errors++;
  end
  expect_lost_count("clearing CNT_OVF_COLS", lost);

  // Narrow write to the counter itself
  apb.strobe = 4'b0001;
  apb.write(RegCntStatLost, 32'h0, refused);
  apb.strobe = 4'b1111;
  if (!refused) begin
    $error("write to CNT_STAT_LOST with PSTRB 0001 not refused");
    errors++;
  end
  expect_lost_count("a refused write of its own", lost);

  // Neighbours, and the oldest record without a pop
  apb.read_ok(RegCntOverrun, value);
  apb.read_ok(RegCntEbLost, value);
  apb.read_ok(RegStat0, value);
  if (!value[StatValidBit] || int'(value[15:0]) != read.sectors[0].tag) begin
    $error("STAT0 0x%08x, expected the record of tag %0d", value, read.sectors[0].tag);
    errors++;
  end
  expect_lost_count("reads of its neighbours", lost);

  apb.write_ok(RegCntStatLost, 32'h1234_5678);
  expect_lost_count("a write of its own", 0);

  // The first sectors keep their records
  read_records();
  if (packet_check.records != HoldSectors - lost) begin
    $error("%0d status records for %0d sectors and %0d lost", packet_check.records, HoldSectors,
           lost);
    errors++;
  end
  foreach (record_tags[i]) begin
    if (record_tags[i] != read.sectors[i].tag) begin
      $error("record %0d has tag %0d, expected %0d", i, record_tags[i], read.sectors[i].tag);
      errors++;
    end
  end
  expect_lost_count("reading the records", 0);
endtask

// Back-to-back short sectors, each with its own bank, so that every sector waits for a bank load
int eb_worst_fill;
int eb_losses;
localparam int EqFloodLength = 24;

// A unit netlist in place of the equalizer's RTL has none of these probes, so a gate-level
// build stops in the tests that use them
task automatic watch_elastic_buffer();
`ifdef SRDC_GATE_LEVEL
  $fatal(1, "the elastic buffer probes are not in a gate-level build");
`else
  forever begin
    @(posedge clk);
    if (rst_n && int'(dut.u_eq2d.u_elastic_buf.fill) > eb_worst_fill)
      eb_worst_fill = int'(dut.u_eq2d.u_elastic_buf.fill);
    if (rst_n && dut.u_eq2d.u_elastic_buf.lose) eb_losses++;
  end
`endif
endtask

// Legal traffic cannot fill the buffer, so the second read stalls the equalizer from the
// testbench: segment 1 of its first sector may not start for 400 clocks. That sector must
// come out cut with OVERRUN and the sector after it bit-exact.
localparam int EqStallClocks = 400;

task automatic stall_equalizer();
`ifdef SRDC_GATE_LEVEL
  $fatal(1, "the equalizer stall is not in a gate-level build");
`else
  force dut.u_eq2d.u_ctrl.go = 1'b0;
  repeat (EqStallClocks) @(posedge clk);
  release dut.u_eq2d.u_ctrl.go;
`endif
endtask

task automatic test_eq_overflow();
  read_plan flood_read;
  read_plan stall_read;
  int lengths[$];
  int flood_fill;
  logic [31:0] value;
  checker_setup();
  packet_check.check_bits = 0;
  for (int s = 0; s < 40; s++) lengths.push_back(EqFloodLength);
  flood_read = new_read(ModeDual, lengths);
  foreach (flood_read.sectors[s]) flood_read.sectors[s].bank_init = s % NumBankEntries;
  stall_read = new_read(ModeDual, '{3000, 2000});
  stall_read.gap_cols = 2000;
  fork
    watch_elastic_buffer();
  join_none
  play_reads();
  fork
    follow_rates();
  join_none

  wait_play_clock(stall_read.rise_clock);
  flood_fill = eb_worst_fill;
  $display("eq_overflow: worst elastic buffer fill %0d of 128 beats over %0d sectors, %0d cut",
           flood_fill, flood_read.sectors.size(), eb_losses);
  if (eb_losses != 0) begin
    $error("legal traffic cut %0d sectors in the elastic buffer", eb_losses);
    errors++;
  end

  wait_play_clock(stall_read.sectors[0].col_clock[900]);
  $display("eq_overflow: worst fill %0d beats up to column 900 of the next sector, a bank change",
           eb_worst_fill);
  packet_check.check_latency = 0;
  stall_equalizer();
  drain();

  apb.read_ok(RegCntEbLost, value);
  $display("eq_overflow: stall cut %0d sectors, worst fill %0d beats, CNT_EB_LOST %0d", eb_losses,
           eb_worst_fill, value);
  if (eb_losses != 1 || value != 1) begin
    $error("%0d sectors cut and CNT_EB_LOST %0d after one stall", eb_losses, value);
    errors++;
  end
  expect_status(stall_read.sectors[0].tag, SectorOverrun);
  expect_status(stall_read.sectors[1].tag, 0);
endtask

// Sixteen 4 KiB sectors mixing modes at their highest rates
task automatic test_throughput();
  read_plan read = new();
  int modes[16] = '{2, 0, 1, 2, 2, 1, 0, 2, 1, 1, 2, 0, 0, 2, 1, 2};
  checker_setup();
  if (freq_ppm == 0) plant.freq_offset = 0.001;
  foreach (modes[i])
    read.sectors.push_back(new_sector(modes[i], modes[i] == ModeConv ? 32768 : 16384));
  mark_last(read);
  reads.push_back(read);
  run_reads();
endtask

// LMS in every mode, back to back, with the dual-reader head between two bins
task automatic test_lms();
  read_plan read = new();
  int modes[4] = '{ModeDual, ModeSrtr, ModeConv, ModeDual};
  int lengths[4] = '{4096, 3000, 4100, 2100};
  checker_setup();
  foreach (modes[i]) begin
    sector_plan sector = new_sector(modes[i], lengths[i]);
    sector.lms_en = 1;
    if (modes[i] == ModeDual) sector.offset_nm = 0.3;
    read.sectors.push_back(sector);
  end
  mark_last(read);
  reads.push_back(read);
  run_reads();
endtask

// Back-to-back sectors of one read that change mode at every start
task automatic test_mode_change();
  read_plan read = new();
  int modes[5] = '{ModeDual, ModeConv, ModeSrtr, ModeDual, ModeSrtr};
  checker_setup();
  foreach (modes[i]) read.sectors.push_back(new_sector(modes[i], 1500));
  mark_last(read);
  reads.push_back(read);
  run_reads();
endtask

// Head-offset estimator. The runner checks bins, reports and segment banks against the model.

// Head offset of the data columns, a value per run of columns
function automatic void set_offsets(sector_plan sector, int first_cols[$], real offsets[$]);
  sector.data_offset.delete();
  for (int c = 0; c < sector.length; c++) begin
    real offset = offsets[0];
    foreach (first_cols[i]) if (c >= first_cols[i]) offset = offsets[i];
    sector.data_offset.push_back(offset);
  end
endfunction

// Offset raised 0.58 nm every segment, over the whole bank range, so that every segment boundary
// switches the bank. A decision sums seven windows and three of them lie in the segment before,
// so consecutive decisions differ by the step, about three bins.
task automatic test_offset_switch(int mode);
  read_plan read;
  int firsts[$];
  real offsets[$];
  checker_setup();
  read = new_read(mode, '{6144, 1500});
  for (int s = 0; s < 6; s++) begin
    firsts.push_back(1024 * s);
    offsets.push_back(-0.2 + 0.58 * s);
  end
  foreach (read.sectors[i]) read.sectors[i].bank_auto = 1;
  read.sectors[0].bank_init = 15;
  set_offsets(read.sectors[0], firsts, offsets);
  run_reads();
  read_records();
endtask

// A step that first moves the bin in the window ending on segment 0's last body column, an
// erased window, and a slow ramp over several bin edges. The bit error check is off, because
// the banks trail the offset on purpose here.
task automatic test_offset_directed(int mode);
  read_plan read;
  real ramp[$];
  int firsts[$];
  read = new_read(mode, '{2048, 3072, 8192});
  foreach (read.sectors[i]) read.sectors[i].bank_auto = 1;
  read.sectors[0].bank_init = 0;
  set_offsets(read.sectors[0], '{0, 768}, '{0.0, 2.7});
  read.sectors[1].offset_nm = 0.6;
  read.sectors[1].bank_init = 5;
  for (int w = 0; w < 32; w++) begin
    firsts.push_back(256 * w);
    ramp.push_back(0.9 + 0.05 * w);
  end
  read.sectors[2].bank_init = 7;
  set_offsets(read.sectors[2], firsts, ramp);
  plant.write_media(reads);
  plant.sample_media(reads);
  void'(place_asperity(read.sectors[1], 1300, 256, 2'b01));
  run_reads();
  read_records();
endtask

// Offset tracking at 18 dB: 15 steps to a sector, to offsets drawn between 0 and 2.5 nm. Every
// step after a sector's first starts at a random column up to 255 past a multiple of 4,096, so
// that steps fall anywhere in a window. The runner judges the bins against the steps in steps.txt.
localparam int TrackStepCols = 4096;
localparam int TrackStepsPerSector = 15;
localparam real TrackOffsetMax = 2.5;
localparam int TrackJitterCols = 256;

task automatic test_offset_track(int mode);
  read_plan read = new();
  int steps = 200;
  int fd;
  random_source rand_steps = new(longint'(seed) * 31 + 5);
  void'($value$plusargs("steps=%d", steps));
  default_snr  = 18.0;
  plant.snr_db = default_snr;
  checker_setup();
  fd = $fopen({out_dir, "/steps.txt"}, "w");
  for (int first = 0; first < steps; first += TrackStepsPerSector) begin
    int count = (steps - first < TrackStepsPerSector) ? steps - first : TrackStepsPerSector;
    sector_plan sector = new_sector(mode, count * TrackStepCols);
    int firsts[$];
    real offsets[$];
    sector.bank_auto = 1;
    sector.bank_init = 0;
    for (int k = 0; k < count; k++) begin
      int jitter = int'($floor(TrackJitterCols * rand_steps.uniform()));
      if (jitter >= TrackJitterCols) jitter = TrackJitterCols - 1;
      firsts.push_back(k * TrackStepCols + ((k == 0) ? 0 : jitter));
      offsets.push_back(TrackOffsetMax * rand_steps.uniform());
    end
    set_offsets(sector, firsts, offsets);
    read.sectors.push_back(sector);
    for (int k = 0; k < count; k++)
      $fwrite(
          fd,
          "%0d %0d %0d %f\n",
          sector.tag,
          firsts[k],
          ((k == count - 1) ? sector.length : firsts[k+1]) - firsts[k],
          offsets[k]
      );
  end
  $fclose(fd);
  mark_last(read);
  reads.push_back(read);
  run_reads();
  read_records();
endtask

// Ready held low over a read of short sectors, so that all eight slots stay live and the later
// sectors find none. A shadow write with a swap pending must then be refused.
task automatic test_slots_full();
  read_plan read;
  int lengths[$];
  bit error;
  packet_check.check_latency = 0;
  checker_setup();
  repeat (12) lengths.push_back(717);
  read = new_read(ModeDual, lengths);
  sink.hold_low = 1;
  play_reads();
  fork
    follow_rates();
  join_none
  wait_play_clock(read.sectors[$].end_clock + 200);
  sink.hold_low = 0;
  drain();

  request_swap();
  apb.write(BankBase, 0, error);
  if (!error) begin
    $error("shadow write with a swap pending was not refused");
    errors++;
  end
endtask

// Gate falls in the preamble, so the sector closes with no columns, and then at the first data
// column, which still lets the columns already in the pipeline through
task automatic test_gate_fall_early();
  read_plan read;
  checker_setup();
  read = new_read(ModeDual, '{1500, 1500});
  read.sectors[0].gate_fall_lead = 40;
  void'(new_read(ModeDual, '{1500}));
  read = new_read(ModeDual, '{1500, 1500});
  read.sectors[0].gate_fall_col = 0;
  void'(new_read(ModeDual, '{1500}));
  run_reads();
endtask

// Gain loop running with a slow gain, where every other test holds it at exactly 1
task automatic test_gain_loop();
  checker_setup();
  fe_loop_setting = {FeLoopValue[31:8], 4'd12, FeLoopValue[3:0]};
  void'(new_read(ModeDual, '{3000}));
  void'(new_read(ModeDual, '{2000, 2000}));
  run_reads();
endtask

// An equalizer stall that cuts a bank_auto sector inside segment 1. The estimator must leave no
// bank entry behind for the cut sector, so the bank_auto sectors after it decode bit-exact.
localparam int CutStallColumn = 1100;

task automatic test_eq_cut_auto();
  read_plan read;
  sector_plan cut;
  int kept;
  logic [31:0] value;
  checker_setup();
  read = new_read(ModeDual, '{4096, 4096, 4096, 4096});
  foreach (read.sectors[s]) read.sectors[s].bank_auto = 1;
  cut = read.sectors[1];
  fork
    watch_elastic_buffer();
  join_none
  play_reads();
  fork
    follow_rates();
  join_none

  wait_play_clock(cut.col_clock[CutStallColumn]);
  packet_check.check_latency = 0;
  stall_equalizer();
  drain();
  read_records();

  apb.read_ok(RegCntEbLost, value);
  kept = packet_check.packet_columns.exists(cut.tag) ? packet_check.packet_columns[cut.tag] : -1;
  $display("eq_cut_auto: tag %0d cut after %0d columns, %0d sectors cut, CNT_EB_LOST %0d", cut.tag,
           kept, eb_losses, value);
  if (eb_losses != 1 || value != 1) begin
    $error("%0d sectors cut and CNT_EB_LOST %0d after one stall", eb_losses, value);
    errors++;
  end
  if (kept < 1024 || kept >= 2048) begin
    $error("tag %0d kept %0d columns, so the cut is not inside segment 1", cut.tag, kept);
    errors++;
  end
  foreach (read.sectors[s])
    expect_status(read.sectors[s].tag, read.sectors[s] == cut ? SectorOverrun : 0);
  if (packet_check.records != read.sectors.size()) begin
    $error("%0d status records for %0d sectors", packet_check.records, read.sectors.size());
    errors++;
  end
endtask

// The output held not ready over a long read of 4 KiB sectors, so that the descriptor port closes
// at 32 sectors in flight and sector 32 starts without a descriptor. The output resumes in sector
// 35, past the whole extent of sector 32, so that a descriptor pairing then would place the rest of
// the read wrongly. Every sector carries its tag in its data, and the runner checks each packet's
// decisions against its tag.
localparam int StallReadSectors = 40;
localparam int StallSectorLength = 16384;
localparam int StallEndSector = MaxInFlight + 3;
localparam int StallEndClocks = 2000;

task automatic test_desc_stall();
  read_plan read;
  read_plan next_read;
  sector_plan late;
  int lengths[$];
  packet_check.check_latency = 0;
  checker_setup();
  repeat (StallReadSectors) lengths.push_back(StallSectorLength);
  read = new_read(ModeDual, lengths);
  next_read = new_read(ModeDual, '{4096, 4096});
  foreach (reads[r]) foreach (reads[r].sectors[s]) reads[r].sectors[s].numbered = 1;
  late = read.sectors[MaxInFlight];
  sink.hold_low = 1;
  play_reads();
  fork
    follow_rates();
  join_none

  wait_play_clock(read.sectors[StallEndSector].start_clock + StallEndClocks);
  $display("desc_stall: %0d descriptors taken when the output resumes in the media of tag %0d",
           ctrl.accepted.items.size(), read.sectors[StallEndSector].tag);
  if (ctrl.accepted.items.size() != MaxInFlight) begin
    $error("%0d descriptors taken with the output held, the port should close at %0d",
           ctrl.accepted.items.size(), MaxInFlight);
    errors++;
  end
  sink.hold_low = 0;
  drain();
  read_records();

  // Outcome in descriptor order: slots, then no slot, the late sector and the abandoned rest
  foreach (read.sectors[s]) begin
    int status = packet_check.closing_status(read.sectors[s].tag);
    int expected = s < 8 ? SectorOverflow : s < MaxInFlight ? SectorNoSlot :
        s == MaxInFlight ? SectorDescLate : SectorAbandoned;
    if (status != expected) begin
      $error("tag %0d (sector %0d of the read) closed with status 0x%02x, expected 0x%02x",
             read.sectors[s].tag, s, status, expected);
      errors++;
    end
  end
  foreach (next_read.sectors[s]) expect_status(next_read.sectors[s].tag, 0);
endtask

// A read at +0.1% whose gate falls in the sec_end clock of its second sector, then a read at
// -0.1%. The next read starts at the gate rise, so its loop must start fresh, hold lock and count
// no slip. The sequencer's ports give the clock of the first sector end, and the gate of the
// second is moved to fall in the predicted clock.
int sequencer_rises[$];
int sequencer_ends[$];

task automatic watch_sequencer();
  forever begin
    @(posedge clk);
    if (rst_n && dut.u_sequencer.read_gate_i && sequencer_rises.size() == 0)
      sequencer_rises.push_back(play_clock);
    if (rst_n && dut.u_sequencer.sec_end_i) sequencer_ends.push_back(play_clock);
  end
endtask

task automatic test_gate_fall_end();
  read_plan first_read;
  read_plan next_read;
  sector_plan ended;
  int gate_lag;
  int end_lag;
  int fall;
  checker_setup();
  first_read = new_read(ModeDual, '{4096, 4096, 4096});
  next_read  = new_read(ModeDual, '{4096, 4096});
  foreach (first_read.sectors[s]) first_read.sectors[s].freq_offset = 0.001;
  foreach (next_read.sectors[s]) next_read.sectors[s].freq_offset = -0.001;
  ended = first_read.sectors[1];
  fork
    watch_sequencer();
  join_none
  play_reads();
  fork
    follow_rates();
  join_none

  // Clocks from the plant's gate to the sequencer, and from a last column to its sec_end
  while (sequencer_ends.size() == 0 && play_clock < ended.col_clock[0]) @(posedge clk);
  if (sequencer_ends.size() == 0 || sequencer_rises.size() == 0) begin
    $error("no sector end before the data of tag %0d", ended.tag);
    errors++;
    drain();
    return;
  end
  gate_lag = sequencer_rises[0] - first_read.rise_clock;
  end_lag = sequencer_ends[0] - first_read.sectors[0].col_clock[$];
  fall = ended.col_clock[$] + end_lag - gate_lag;
  $display(
      "gate_fall_end: gate %0d clocks to the sequencer, sec_end %0d clocks after the last column, gate falls at clock %0d",
      gate_lag, end_lag, fall);
  for (int clock = fall; clock < first_read.fall_clock; clock++) plant.gate[clock] = 0;
  first_read.fall_clock = fall;
  drain();
  read_records();

  // A fall in the sec_end clock ends the sector normally and abandons the rest of the read
  expect_status(first_read.sectors[0].tag, 0);
  expect_status(ended.tag, 0);
  expect_status(first_read.sectors[2].tag, SectorAbandoned);
  foreach (next_read.sectors[s]) begin
    int tag = next_read.sectors[s].tag;
    int slips = record_slips.exists(tag) ? record_slips[tag] : -1;
    expect_status(tag, 0);
    if (slips != 0) begin
      $error("tag %0d after the gate rise counts %0d loop slips", tag, slips);
      errors++;
    end
  end
endtask

// Reads that find no descriptor until 255 are owed. The next one gives up pairing, a read while
// it is given up starts no sector, and every descriptor taken then is retired DESC_LATE. A
// datapath reset ends it, and the read after the reset must pair and decode.
localparam int PairLostReads = 257;
localparam int PairLostResumeCols = 150000;
int sector_starts;

task automatic count_sector_starts();
  forever begin
    @(posedge clk);
    if (rst_n && dut.u_sequencer.sec_start_o) sector_starts++;
  end
endtask

task automatic test_pair_lost();
  read_plan lost_reads[$];
  read_plan after_read;
  logic [31:0] status;
  int starts_before;
  int flush_clock;
  checker_setup();
  for (int r = 0; r < PairLostReads; r++) begin
    read_plan read = new_read(ModeDual, '{24});
    read.gap_cols  = 60;
    read.tail_cols = 60;
    lost_reads.push_back(read);
  end
  after_read = new_read(ModeDual, '{2000});
  after_read.gap_cols = PairLostResumeCols;
  fork
    count_sector_starts();
  join_none
  play_reads();
  foreach (ctrl.pending[i])
    if (ctrl.pending[i].sector == lost_reads[0].sectors[0])
      ctrl.pending[i].not_before = lost_reads[$].fall_clock + 40;
  hold_read(after_read);
  fork
    follow_rates();
  join_none

  // One start per read up to the one that gives up pairing, none in the read after it
  wait_play_clock(lost_reads[$].rise_clock);
  starts_before = sector_starts;
  wait_play_clock(lost_reads[$].fall_clock + 20);
  apb.read_ok(RegStatus, status);
  if ((status & StatusPairLost) == 0) begin
    $error("STATUS 0x%08x after %0d reads without a descriptor, PAIR_LOST clear", status,
           PairLostReads - 1);
    errors++;
  end
  if (starts_before != PairLostReads - 1 || sector_starts != starts_before) begin
    $error("%0d sector starts before the last read and %0d in it, expected %0d and none",
           starts_before, sector_starts - starts_before, PairLostReads - 1);
    errors++;
  end

  // Every descriptor is retired, then the reset gives the pairing back
  while (packet_check.packets < PairLostReads && play_clock < after_read.rise_clock) @(posedge clk);
  apb.read_ok(RegStatus, status);
  if ((status & StatusPairLost) == 0) begin
    $error("STATUS 0x%08x with every descriptor retired, PAIR_LOST clear", status);
    errors++;
  end
  flush_clock = play_clock;
  apb.write_ok(RegCtrl, CtrlDpReset);
  status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < after_read.rise_clock)
    apb.read_ok(RegStatus, status);
  if ((status & (StatusFlushBusy | StatusPairLost)) != 0) begin
    $error("STATUS 0x%08x after the datapath reset", status);
    errors++;
  end
  apb.read_ok(RegIntStatus, status);
  apb.write_ok(RegIntStatus, IntFlushDone);

  // The model takes the reset as lasting FLUSH_GUARD clocks
  wait_play_clock(flush_clock + 2100);
  if (play_clock >= after_read.rise_clock - 100) begin
    $error("the datapath reset at clock %0d leaves no room before the next read at %0d",
           flush_clock, after_read.rise_clock);
    errors++;
  end
  release_read(after_read);
  drain();
  foreach (lost_reads[r]) expect_status(lost_reads[r].sectors[0].tag, SectorDescLate);
  expect_status(after_read.sectors[0].tag, 0);
endtask

// Given-up pairing ended by a datapath reset that waits behind a held output. A read rises
// during the flush and gets no sector, so the first descriptor taken after the flush is retired
// DESC_LATE for it and every later read pairs with its own. Every sector carries its tag in its
// data, and the runner checks each packet against its tag.
localparam int FlushHoldClocks = 5000;
localparam int FlushRiseClocks = 1000;
localparam int FlushLaterGapCols = 16000;
localparam int FlushInFlight = 8;

task automatic test_pair_lost_flush();
  read_plan lost_reads[$];
  read_plan flush_read;
  read_plan later_reads[$];
  logic [31:0] status;
  int flush_clock;
  int busy_clock;
  int drop_pct = sink.drop_pct;
  checker_setup();
  packet_check.check_latency = 0;
  for (int r = 0; r < PairLostReads; r++) begin
    read_plan read = new_read(ModeDual, '{24});
    read.gap_cols  = 60;
    read.tail_cols = 60;
    lost_reads.push_back(read);
  end
  flush_read = new_read(ModeDual, '{2000});
  flush_read.gap_cols = PairLostResumeCols;
  later_reads.push_back(new_read(ModeDual, '{4096, 4096}));
  later_reads[0].gap_cols = FlushLaterGapCols;
  later_reads.push_back(new_read(ModeDual, '{2000}));
  later_reads.push_back(new_read(ModeDual, '{4096, 3000, 4096}));
  foreach (reads[r]) foreach (reads[r].sectors[s]) reads[r].sectors[s].numbered = 1;
  play_reads();
  foreach (ctrl.pending[i])
    if (ctrl.pending[i].sector == lost_reads[0].sectors[0])
      ctrl.pending[i].not_before = lost_reads[$].fall_clock + 40;
  hold_read(flush_read);
  foreach (later_reads[r]) hold_read(later_reads[r]);
  fork
    follow_rates();
    poll_records();
  join_none

  // The retired packets leave slowly, so that their records can be read as they go and the
  // status FIFO has room for the FLUSHED records. The output is held with a few still in flight,
  // so that one of them waits at the port.
  sink.drop_pct = 97;
  while (packet_check.packets < PairLostReads - FlushInFlight &&
         play_clock < flush_read.rise_clock - FlushRiseClocks)
    @(posedge clk);
  sink.hold_low = 1;
  sink.drop_pct = drop_pct;
  polling = 0;
  wait_play_clock(flush_read.rise_clock - FlushRiseClocks);
  apb.read_ok(RegStatus, status);
  if ((status & StatusPairLost) == 0 || !tvalid || ctrl.accepted.items.size() != PairLostReads)
  begin
    $error("before the reset: STATUS 0x%08x, TVALID %0b, %0d of %0d descriptors taken", status,
           tvalid, ctrl.accepted.items.size(), PairLostReads);
    errors++;
  end

  flush_clock = play_clock;
  apb.write_ok(RegCtrl, CtrlDpReset);
  packet_check.skip_limit = ctrl.accepted.items.size();
  release_read(flush_read);
  foreach (later_reads[r]) release_read(later_reads[r]);
  wait_play_clock(flush_read.rise_clock + 1);
  apb.read_ok(RegStatus, status);
  if ((status & StatusFlushBusy) == 0) begin
    $error("the flush was over before the read rose at clock %0d", flush_read.rise_clock);
    errors++;
  end

  // Release the output and wait for the flush
  wait_play_clock(flush_clock + FlushHoldClocks);
  sink.hold_low = 0;
  status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < later_reads[0].rise_clock)
    apb.read_ok(RegStatus, status);
  busy_clock = play_clock;
  if ((status & (StatusFlushBusy | StatusPairLost)) != 0) begin
    $error("STATUS 0x%08x after the datapath reset", status);
    errors++;
  end
  $display(
      "pair_lost_flush: reset at clock %0d, read rise at %0d, flush over by %0d, next read at %0d",
      flush_clock, flush_read.rise_clock, busy_clock, later_reads[0].rise_clock);
  apb.read_ok(RegIntStatus, status);
  apb.write_ok(RegIntStatus, IntFlushDone);
  read_records();
  drain();
  read_records();

  apb.read_ok(RegCntStatLost, status);
  if (status != 0) begin
    $error("%0d status records lost", status);
    errors++;
  end
  foreach (lost_reads[r]) begin
    int tag = lost_reads[r].sectors[0].tag;
    if (!packet_check.flushed.exists(tag)) expect_status(tag, SectorDescLate);
  end
  expect_status(flush_read.sectors[0].tag, SectorDescLate);
  foreach (later_reads[r])
    foreach (later_reads[r].sectors[s]) expect_status(later_reads[r].sectors[s].tag, 0);
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
endtask

// A read whose chained sector waits for its descriptor, once ended by a datapath reset with the
// gate still high and once by a gate fall with a reset after it. Either way the read ends there:
// its next descriptor is retired DESC_LATE, the rest of it ABANDONED, and the next read pairs.
// The wide sync window is written once each read's first sector has paired, so only the waiting
// sector takes it and its deadline comes long after the kill.
localparam logic [31:0] KillSyncWindow = {16'd64, 16'd4000};
localparam int KillWaitClocks = 100;
localparam int KillFallDelay = 20;
localparam int KillReleaseDelay = 40;

function automatic void hold_rest_of_read(read_plan read, int release_clock);
  foreach (ctrl.pending[i])
  for (int s = 1; s < read.sectors.size(); s++)
  if (ctrl.pending[i].sector == read.sectors[s]) ctrl.pending[i].not_before = release_clock;
endfunction

function automatic void gate_low_from(read_plan read, int clock);
  for (int c = clock; c < read.fall_clock; c++) plant.gate[c] = 0;
  read.fall_clock = clock;
endfunction

task automatic wait_sector_starts(int count, int limit, output bit reached);
  while (sector_starts < count && play_clock < limit) @(posedge clk);
  reached = sector_starts >= count;
endtask

task automatic wait_flush(int limit, output bit done);
  logic [31:0] status = StatusFlushBusy;
  while ((status & StatusFlushBusy) != 0 && play_clock < limit) apb.read_ok(RegStatus, status);
  done = (status & StatusFlushBusy) == 0;
  if (done) apb.write_ok(RegIntStatus, IntFlushDone);
endtask

// Packet and record of one tag
function automatic void expect_outcome(int tag, int status, int columns);
  int packet_status = -1;
  int packet_columns = -1;
  int record_status = -1;
  if (packet_check.packet_status.exists(tag)) begin
    packet_status  = packet_check.packet_status[tag];
    packet_columns = packet_check.packet_columns[tag];
  end
  if (record_words.exists(tag)) record_status = int'(record_words[tag][0][23:16]);
  if (packet_status != status || packet_columns != columns || record_status != status) begin
    $error(
        "tag %0d: packet status %0d with %0d columns, record status %0d, expected status %0d with %0d columns",
        tag, packet_status, packet_columns, record_status, status, columns);
    errors++;
  end
endfunction

// Outcome of every descriptor of the two cases, after the drain
task automatic check_wait_kill(read_plan reset_read, read_plan after_reset, read_plan fall_read,
                               read_plan after_fall);
  int reset_tag = reset_read.sectors[0].tag;
  int expected_tags[$];

  // The reset read's first sector left before the reset, was closed by it or was flushed
  if (packet_check.flushed.exists(reset_tag)) begin
    $display("wait_kill: tag %0d flushed", reset_tag);
  end else begin
    int closing = packet_check.closing_status(reset_tag);
    if (closing == 0) expect_outcome(reset_tag, 0, reset_read.sectors[0].length);
    else if (closing != SectorTruncated) begin
      $error("tag %0d in flight at the reset closed with status 0x%02x", reset_tag, closing);
      errors++;
    end
    $display("wait_kill: tag %0d left with status 0x%02x", reset_tag, closing);
    expected_tags.push_back(reset_tag);
  end
  expect_outcome(reset_read.sectors[1].tag, SectorDescLate, 0);
  expect_outcome(reset_read.sectors[2].tag, SectorAbandoned, 0);
  expect_outcome(after_reset.sectors[0].tag, 0, after_reset.sectors[0].length);
  expect_outcome(fall_read.sectors[0].tag, 0, fall_read.sectors[0].length);
  expect_outcome(fall_read.sectors[1].tag, SectorDescLate, 0);
  expect_outcome(fall_read.sectors[2].tag, SectorAbandoned, 0);
  expect_outcome(after_fall.sectors[0].tag, 0, after_fall.sectors[0].length);

  // Packet order, one record per descriptor, and no start at the gates after a kill
  for (int s = 1; s < 3; s++) expected_tags.push_back(reset_read.sectors[s].tag);
  expected_tags.push_back(after_reset.sectors[0].tag);
  foreach (fall_read.sectors[s]) expected_tags.push_back(fall_read.sectors[s].tag);
  expected_tags.push_back(after_fall.sectors[0].tag);
  if (left_tags != expected_tags) begin
    $error("packets left in the order %p, expected %p", left_tags, expected_tags);
    errors++;
  end
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
  if (sector_starts != 6) begin
    $error("%0d sector starts, expected 6", sector_starts);
    errors++;
  end
endtask

task automatic test_wait_kill();
  read_plan reset_read;
  read_plan after_reset;
  read_plan fall_read;
  read_plan after_fall;
  int kill_clock;
  int first_tag;
  bit reached;
  bit flushed;
  checker_setup();
  next_tag = 500;
  reset_read = new_read(ModeDual, '{3000, 3000, 3000});
  after_reset = new_read(ModeDual, '{2000});
  next_tag = 510;
  fall_read = new_read(ModeDual, '{3000, 3000, 3000});
  after_fall = new_read(ModeDual, '{2000});
  first_tag = fall_read.sectors[0].tag;
  fork
    count_sector_starts();
    log_packets();
  join_none
  play_reads();
  hold_rest_of_read(reset_read, 1 << 30);
  hold_rest_of_read(fall_read, 1 << 30);

  // Reset while the chained sector waits, gate high
  wait_play_clock(reset_read.rise_clock + 40);
  apb.write_ok(RegFeSyncWin, KillSyncWindow);
  wait_sector_starts(2, reset_read.fall_clock, reached);
  if (reached) begin
    wait_play_clock(play_clock + KillWaitClocks);
    if (dut.u_sequencer.sec_ctx_valid_o || !read_gate) begin
      $error("before the reset: sec_ctx_valid %0b, read gate %0b", dut.u_sequencer.sec_ctx_valid_o,
             read_gate);
      errors++;
    end
    kill_clock = play_clock;
    apb.write_ok(RegCtrl, CtrlDpReset);
    packet_check.skip_limit = ctrl.accepted.items.size();
    wait_flush(reset_read.fall_clock - KillFallDelay, flushed);
    if (!flushed) begin
      $error("datapath reset at clock %0d still busy at the planned gate fall", kill_clock);
      errors++;
    end
    apb.write_ok(RegFeSyncWin, sync_window(after_reset.sectors[0]));
    gate_low_from(reset_read, play_clock + KillFallDelay);
    $display("wait_kill: reset at clock %0d, flush over by %0d, gate falls at %0d", kill_clock,
             play_clock, reset_read.fall_clock);
  end else begin
    $error("%0d sector starts by clock %0d, expected 2", sector_starts, play_clock);
    errors++;
  end
  hold_rest_of_read(reset_read, reset_read.fall_clock + KillReleaseDelay);

  // Gate fall while the chained sector waits, reset once the first sector's packet has left
  wait_play_clock(fall_read.rise_clock + 40);
  apb.write_ok(RegFeSyncWin, KillSyncWindow);
  wait_sector_starts(5, fall_read.fall_clock, reached);
  if (reached) begin
    gate_low_from(fall_read, play_clock + KillWaitClocks);
    wait_play_clock(fall_read.fall_clock - 1);
    if (dut.u_sequencer.sec_ctx_valid_o) begin
      $error("tag %0d paired before the gate fall", fall_read.sectors[1].tag);
      errors++;
    end
    apb.write_ok(RegFeSyncWin, sync_window(after_fall.sectors[0]));
    while (!packet_check.packet_status.exists(first_tag) && play_clock < after_fall.rise_clock)
      @(posedge clk);
    repeat (4) @(posedge clk);
    kill_clock = play_clock;
    apb.write_ok(RegCtrl, CtrlDpReset);
    wait_flush(after_fall.rise_clock, flushed);
    if (!flushed || play_clock + KillReleaseDelay + 200 > after_fall.rise_clock) begin
      $error("datapath reset at clock %0d over by %0d leaves no room before the read at %0d",
             kill_clock, play_clock, after_fall.rise_clock);
      errors++;
    end
    $display("wait_kill: gate falls at clock %0d, reset at %0d, flush over by %0d",
             fall_read.fall_clock, kill_clock, play_clock);
  end else begin
    $error("%0d sector starts by clock %0d, expected 5", sector_starts, play_clock);
    errors++;
  end
  hold_rest_of_read(fall_read, play_clock + KillReleaseDelay);
  drain();
  read_records();
  check_wait_kill(reset_read, after_reset, fall_read, after_fall);
endtask

// Back-to-back sectors of the longest length at a frequency offset, the first mark destroyed.
// The missed sector takes its nominal extent, and the next mark must still fall inside its
// window, so every later sector syncs and holds the lock bound in every block.
localparam int CascadeLength = 65535;
localparam int CascadeSectors = 3;

task automatic test_miss_cascade();
  read_plan read;
  int lengths[$];
  int length = CascadeLength;
  void'($value$plusargs("length=%d", length));
  reset_sync_window = $test$plusargs("sync_win_reset");
  checker_setup();
  if (freq_ppm == 0) plant.freq_offset = 0.001;
  repeat (CascadeSectors) lengths.push_back(length);
  read = new_read(ModeDual, lengths);
  read.sectors[0].sync_destroyed = 1;
  for (int s = 1; s < read.sectors.size(); s++) captured[read.sectors[s].tag] = {};
  fork
    capture_columns();
  join_none
  run_reads();
  read_records();

  expect_status(read.sectors[0].tag, SectorSyncMiss);
  for (int s = 1; s < read.sectors.size(); s++) begin
    sector_plan sector = read.sectors[s];
    int total = 0;
    int worst = 0;
    int worst_column = 0;
    expect_status(sector.tag, 0);
    if (captured[sector.tag].size() != sector.length) begin
      $error("tag %0d: %0d of %0d columns captured", sector.tag, captured[sector.tag].size(),
             sector.length);
      errors++;
      continue;
    end
    for (int b = 0; b + HoldBlock <= sector.length; b += HoldBlock) begin
      int count = block_errors(sector, b, HoldBlock);
      total += count;
      if (count > worst) begin
        worst = count;
        worst_column = b;
      end
    end
    $display(
        "miss_cascade: tag %0d, %0d ppm, %0d bit errors in %0d bits, worst block at column %0d has %0d (limit %0d)",
        sector.tag, int'(plant.freq_offset * 1.0e6), total, sector.length * tracks_of(sector),
        worst_column, worst, HoldBlockLimit[ModeDual]);
    if (worst > HoldBlockLimit[ModeDual]) begin
      $error("tag %0d lost lock: %0d errors in the block at column %0d", sector.tag, worst,
             worst_column);
      errors++;
    end
  end
endtask

// Long stretches of the output held low while the four engines finish segments. A sector whose
// last segment is short lets that engine finish ahead of the one dispatched before it, so the
// engines' output areas fill while the reassembly waits for the earlier segment. Every packet
// must match the model or end early with its status, with one TLAST per sector.
localparam int ObufSectors = 16;
localparam int ObufHoldMin = 100;
localparam int ObufHoldMax = 1500;
localparam int ObufFreeMin = 300;
localparam int ObufFreeMax = 1500;

// Clocks in which some engine has no output area left to promise
int room_waits;

task automatic watch_output_room();
  forever begin
    @(posedge clk);
    if (rst_n && dut.u_detector.ob_room != '1) room_waits++;
  end
endtask

task automatic hold_output_in_stretches(int last_clock);
  random_source stretches = new(longint'(seed) * 13 + 5);
  while (play_clock < last_clock) begin
    sink.hold_low = 1;
    repeat (ObufHoldMin + stretches.below(ObufHoldMax - ObufHoldMin)) @(posedge clk);
    sink.hold_low = 0;
    repeat (ObufFreeMin + stretches.below(ObufFreeMax - ObufFreeMin)) @(posedge clk);
  end
endtask

task automatic test_obuf_hold();
  read_plan read;
  int lengths[$];
  int overflowed = 0;
  int overran = 0;
  int dropped = 0;
  logic [31:0] ovf_cols;
  logic [31:0] overrun_segments;
  int full_segments = 4;
  int short_columns = 1;
  void'($value$plusargs("full=%d", full_segments));
  void'($value$plusargs("short=%d", short_columns));
  packet_check.check_latency = 0;
  checker_setup();
  if (freq_ppm == 0) plant.freq_offset = 0.001;

  // One to full_segments full segments, then a short one
  for (int i = 0; i < ObufSectors; i++)
    lengths.push_back(1024 * (1 + i % full_segments) + short_columns + 16 * (i / 4));
  read = new_read(ModeDual, lengths);
  foreach (read.sectors[s]) read.sectors[s].numbered = 1;
  play_reads();
  fork
    follow_rates();
    hold_output_in_stretches(read.sectors[$].end_clock);
    watch_output_room();
  join_none
  drain();
  read_records();

  // Status and column count of every packet
  foreach (read.sectors[s]) begin
    int tag = read.sectors[s].tag;
    int status = packet_check.closing_status(tag);
    if ((status & ~(SectorOverflow | SectorOverrun)) != 0) begin
      $error("tag %0d closed with status 0x%02x", tag, status);
      errors++;
    end
    if ((status & SectorOverflow) != 0) overflowed++;
    if ((status & SectorOverrun) != 0) overran++;
    if (status == SectorOverflow)
      dropped += read.sectors[s].length - packet_check.packet_columns[tag];
  end
  apb.read_ok(RegCntOvfCols, ovf_cols);
  apb.read_ok(RegCntOverrun, overrun_segments);
  $display(
      "obuf_hold: %0d sectors, %0d OVERFLOW, %0d OVERRUN, CNT_OVF_COLS %0d (%0d columns missing), CNT_OVERRUN %0d, %0d clocks without output room",
      read.sectors.size(), overflowed, overran, ovf_cols, dropped, overrun_segments, room_waits);
  if (overflowed == 0 || overflowed == read.sectors.size()) begin
    $error("%0d of %0d sectors overflowed, so the holds give no mix of whole and cut packets",
           overflowed, read.sectors.size());
    errors++;
  end
  if (overran == 0 && int'(ovf_cols) != dropped) begin
    $error("CNT_OVF_COLS %0d for %0d columns dropped", ovf_cols, dropped);
    errors++;
  end
  if (packet_check.records != read.sectors.size()) begin
    $error("%0d status records for %0d sectors", packet_check.records, read.sectors.size());
    errors++;
  end
endtask

// A read whose gate falls in the data of its second sector is followed two clocks later by a
// one-sector read whose gate is high for only a few clocks. That sector is paired, but it is
// aborted before its run can start, 16 clocks after the first abort (its sector clock 14), or
// just after. It must still close with an empty TRUNCATED packet and a record.
localparam int AbortRunClock = 14;
localparam int AbortLastClock = 18;
localparam int AbortLatePairClock = 2;
// A descriptor taken in sector clock 2 pairs only if the gate is still high in clock 3
localparam int AbortLateFirst = 5;

task automatic test_abort_before_run();
  random_source draw = new(longint'(seed) * 17 + 9);
  read_plan cut_reads[$];
  read_plan short_reads[$];
  int abort_clocks[$];
  bit late[$];
  for (int variant = 0; variant < 2; variant++)
  for (int clock = variant ? AbortLateFirst : 1; clock <= AbortLastClock; clock++) begin
    read_plan cut = new_read(ModeDual, '{300 + draw.below(300), 400 + draw.below(200)});
    read_plan short_read = new_read(ModeDual, '{1});
    cut.sectors[1].gate_fall_col = 100 + draw.below(200);
    short_read.gap_cols = 0;
    short_read.tail_cols = 0;
    cut_reads.push_back(cut);
    short_reads.push_back(short_read);
    abort_clocks.push_back(clock);
    late.push_back(variant);
  end
  void'(new_read(ModeDual, '{1500, 1500}));
  play_reads();

  // Gate of each short read: low for two clocks after the cut, then high until its abort
  foreach (short_reads[i]) begin
    int pulse = cut_reads[i].fall_clock + 2;
    for (int c = short_reads[i].rise_clock; c < short_reads[i].fall_clock; c++) plant.gate[c] = 0;
    for (int c = 0; c < abort_clocks[i]; c++) plant.gate[pulse+c] = 1;
    short_reads[i].rise_clock = pulse;
    short_reads[i].fall_clock = pulse + abort_clocks[i];
    if (late[i])
      foreach (ctrl.pending[p])
      if (ctrl.pending[p].sector == short_reads[i].sectors[0])
        ctrl.pending[p].not_before = pulse + 1 + AbortLatePairClock;
  end
  fork
    follow_rates();
    poll_records();
  join_none
  drain();
  polling = 0;
  repeat (200) @(posedge clk);
  read_records();

  foreach (short_reads[i]) begin
    sector_plan short_sector = short_reads[i].sectors[0];
    int tag = short_sector.tag;
    expect_status(cut_reads[i].sectors[0].tag, 0);
    expect_status(cut_reads[i].sectors[1].tag, SectorTruncated);
    expect_status(tag, SectorTruncated);
    if (!packet_check.packet_columns.exists(tag) || packet_check.packet_columns[tag] != 0) begin
      $error("tag %0d aborted in sector clock %0d (%s) has no empty packet", tag, abort_clocks[i],
             late[i] ? "late pairing" : "paired at the start");
      errors++;
    end
    if (!record_words.exists(tag)) begin
      $error("tag %0d aborted in sector clock %0d has no status record", tag, abort_clocks[i]);
      errors++;
    end else if (record_words[tag][0][25:24] != '0 || record_words[tag][StatWords-1:1] != '0) begin
      $error("record of tag %0d aborted before its run has a sync result or counters", tag);
      errors++;
    end
  end
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
  $display("abort_before_run: %0d sectors aborted in sector clocks 1 to %0d, run from clock %0d",
           short_reads.size(), AbortLastClock, AbortRunClock);
endtask

// A descriptor with mode 3 runs as a dual-reader sector. The same read follows with mode 2 on a
// copy of its samples, so both must give the same packet and record. The head steps at column
// 1,500, so the estimator moves the bank of the later segments.
localparam int AliasMode = 3;
localparam int AliasLength = 4096;
localparam int AliasStepColumn = 1500;
localparam real AliasStepNm = 2.2;
localparam int AliasCopyMargin = 40;

// Plays the samples and gate of one read again at the gate rise of another, whose sectors take
// over the bits and clocks of the source's. The samples can be those without the asperities.
function automatic void copy_read(read_plan source, read_plan target,
                                  bit without_asperities = 0);
  int shift = target.rise_clock - source.rise_clock;
  int first = source.rise_clock - AliasCopyMargin;
  int last = source.fall_clock + AliasCopyMargin;
  bit same_sectors = source.sectors.size() == target.sectors.size();
  if (same_sectors)
    foreach (source.sectors[s])
    same_sectors &= source.sectors[s].length == target.sectors[s].length;
  if (!same_sectors || first + shift <= last || last + shift >= plant.gate.size() ||
      target.fall_clock - target.rise_clock > source.fall_clock - source.rise_clock +
      AliasCopyMargin) begin
    $error("read at clock %0d does not fit a copy of the read at clock %0d", target.rise_clock,
           source.rise_clock);
    errors++;
    return;
  end
  for (int c = first; c < last; c++) begin
    for (int k = 0; k < 4; k++) begin
      plant.afe_r0[c+shift][k] = without_asperities ? plant.clean_r0[c][k] : plant.afe_r0[c][k];
      plant.afe_r1[c+shift][k] = without_asperities ? plant.clean_r1[c][k] : plant.afe_r1[c][k];
    end
    plant.gate[c+shift] = plant.gate[c];
  end
  target.fall_clock = source.fall_clock + shift;
  foreach (source.sectors[s]) begin
    sector_plan from = source.sectors[s];
    sector_plan to = target.sectors[s];
    to.bits = from.bits;
    to.col_clock.delete();
    foreach (from.col_clock[c]) to.col_clock.push_back(from.col_clock[c] + shift);
    to.start_clock = from.start_clock + shift;
    to.end_clock = from.end_clock + shift;
  end
endfunction

function automatic bit same_columns(int first_tag, int second_tag);
  if (captured[first_tag].size() != captured[second_tag].size()) return 0;
  foreach (captured[first_tag][c]) if (captured[first_tag][c] != captured[second_tag][c]) return 0;
  return 1;
endfunction

task automatic test_mode3_offset();
  read_plan alias_read;
  read_plan dual_read;
  int alias_tag;
  int dual_tag;
  int windows = 0;
  alias_read = new_read(ModeDual, '{AliasLength});
  dual_read  = new_read(ModeDual, '{AliasLength});
  dual_read.gap_cols = 2000;
  foreach (reads[r]) begin
    reads[r].sectors[0].bank_auto = 1;
    reads[r].sectors[0].bank_init = 0;
    set_offsets(reads[r].sectors[0], '{0, AliasStepColumn}, '{0.0, AliasStepNm});
  end
  alias_read.sectors[0].mode = AliasMode;
  alias_tag = alias_read.sectors[0].tag;
  dual_tag = dual_read.sectors[0].tag;
  captured[alias_tag] = {};
  captured[dual_tag] = {};
  fork
    capture_columns();
  join_none
  play_reads();
  copy_read(alias_read, dual_read);
  drain();
  read_records();

  if (!same_columns(alias_tag, dual_tag)) begin
    $error("mode 3 packet (tag %0d, %0d columns) differs from mode 2 (tag %0d, %0d columns)",
           alias_tag, captured[alias_tag].size(), dual_tag, captured[dual_tag].size());
    errors++;
  end
  if (!record_words.exists(alias_tag) || !record_words.exists(dual_tag)) begin
    $error("no status record for tag %0d or %0d", alias_tag, dual_tag);
    errors++;
    return;
  end
  for (int w = 3; w < StatWords; w++)
  for (int b = 0; b < 4; b++) windows += int'(record_words[alias_tag][w][8*b+:8]);
  $display("mode3_offset: mode 3 record %08x %08x, mode 2 record %08x %08x, %0d windows decided",
           record_words[alias_tag][0], record_words[alias_tag][2], record_words[dual_tag][0],
           record_words[dual_tag][2], windows);
  if (record_words[alias_tag][0][31:16] != record_words[dual_tag][0][31:16] ||
      record_words[alias_tag][StatWords-1:1] != record_words[dual_tag][StatWords-1:1]) begin
    $error("record of the mode 3 sector differs from that of the same sector in mode 2");
    errors++;
  end
  if (!record_words[alias_tag][2][20] || windows != AliasLength / 256) begin
    $error("mode 3 sector: BIN_VALID %0b and %0d deciding windows, expected %0d",
           record_words[alias_tag][2][20], windows, AliasLength / 256);
    errors++;
  end
endtask

// Asperity sweep. A seed sets the plant's SNR and frequency offset and plays four reads of two
// sectors with an asperity in every sector. We then play the same reads again from the samples
// without the asperities, so every block after an asperity can be held against the same block
// decoded without it.

localparam int SweepSnrFirst = 28;
localparam int SweepSnrCount = 5;
localparam real SweepOffset[3] = '{0.0, 0.001, -0.001};
localparam int SweepModes[4] = '{ModeDual, ModeDual, ModeSrtr, ModeConv};
localparam int SweepLength = 6144;
localparam int SweepAsperity = 256;
localparam real SweepLagFirst = 80.0;
localparam real SweepLagSpan = 7.0;
localparam int SweepColumnFirst[2] = '{1200, 960};
localparam int SweepColumnLast[2] = '{2700, 1020};

// The output of a column can depend on samples this far on: the traceback of its 64-step block
// starts 128 steps past the block start, cut at the end of the segment stream, and the equalizer
// reads 6 columns ahead.
localparam int SegmentColumns = 1024;
localparam int SegmentOverlap = 64;
localparam int TraceBlock = 64;
localparam int TraceSpan = 128;
localparam int EqualizerLead = 6;

function automatic int decode_reach(sector_plan sector, int column);
  int segment = column / SegmentColumns;
  int stream_first = (segment == 0) ? 0 : SegmentColumns * segment - SegmentOverlap;
  int stream_end = SegmentColumns * (segment + 1) + SegmentOverlap;
  int block_start = (column - stream_first) / TraceBlock * TraceBlock;
  int traced = stream_first + block_start + TraceSpan;
  if (stream_end > sector.length) stream_end = sector.length;
  if (traced > stream_end) traced = stream_end;
  return traced - 1 + EqualizerLead;
endfunction

// Outcomes of one asperity
localparam int SweepRelocked = 0;
localparam int SweepNoRelock = 1;

// A 1024-column stretch with more than a quarter of its bits wrong has lost lock, as in the float
// model's clean statistics
localparam int LockStretch = 1024;
localparam real LockLostShare = 0.25;

function automatic bit lost_lock(sector_plan sector);
  for (int b = 0; b + LockStretch <= sector.length; b += LockStretch)
  if (real'(block_errors(sector, b, LockStretch)) > LockLostShare * LockStretch * tracks_of(sector))
    return 1;
  return 0;
endfunction

function automatic int judge_sweep(sector_plan sector, sector_plan replay, asperity_t asperity,
                                   int column, int position, string level, int fd,
                                   output bit replay_lost);
  int first;
  int last;
  int run_first;
  int run_last;
  int relock;
  int total;
  int replay_total;
  int blocks;
  int differ = 0;
  int compared = 0;
  string place = "first";
  string relock_text = "no relock column";
  string replay_text = "in lock";
  if (captured[sector.tag].size() != sector.length ||
      captured[replay.tag].size() != replay.length) begin
    $error("tag %0d: %0d of %0d columns captured and %0d in its replay (tag %0d), so the asperity at column %0d cannot be judged",
           sector.tag, captured[sector.tag].size(), sector.length, captured[replay.tag].size(),
           replay.tag, column);
    errors++;
    return SweepNoRelock;
  end
  check_covered(sector, asperity, first, last);
  if (first < 0) return SweepNoRelock;
  erased_run(sector, first, last, run_first, run_last);

  // Block errors of both decodes
  for (int b = 0; b + RelockBlock <= sector.length; b += RelockBlock)
  $fwrite(fd, "tag %0d replay %0d mode %0d column %0d errors %0d replay %0d\n", sector.tag,
          replay.tag, sector.mode, b, block_errors(sector, b), block_errors(replay, b));
  relock = relock_column(sector, replay, run_last + 1, total, replay_total, blocks);
  replay_lost = lost_lock(replay);

  // Copy check. The first sector of a read starts fresh in both plays, so every column whose
  // decode ends before the erased run must match. The second takes over the integrator of the
  // first, which the asperity has moved.
  for (int c = 0; c < run_first && decode_reach(sector, c) < run_first; c++) begin
    compared++;
    differ += captured[sector.tag][c] != captured[replay.tag][c];
  end
  if (position == 0 && (differ != 0 || compared == 0)) begin
    $error("tag %0d: %0d of the %0d columns ahead of the asperity differ in the replay (tag %0d)",
           sector.tag, differ, compared, replay.tag);
    errors++;
  end

  if (position != 0) place = "second";
  if (relock >= 0)
    relock_text = $sformatf("relocks at column %0d, %0d after the run", relock,
                            relock - run_last - 1);
  if (replay_lost) replay_text = "lost lock without the asperity";
  $display(
      "asperity_sweep: tag %0d mode %0d %s sector, %s, asperity at column %0d, columns %0d to %0d erased, %s, replay tag %0d %s (%0d and %0d errors in %0d blocks), %0d of %0d columns ahead differ",
      sector.tag, sector.mode, place, level, column, run_first, run_last, relock_text, replay.tag,
      replay_text, total, replay_total, blocks, differ, compared);
  if (relock < 0 || relock - run_last - 1 > RelockColumns) begin
    $error("tag %0d: no relock within %0d columns of the asperity at column %0d", sector.tag,
           RelockColumns, column);
    errors++;
    return SweepNoRelock;
  end
  return SweepRelocked;
endfunction

task automatic test_asperity_sweep();
  random_source draws = new(longint'(seed) * 977 + 64'h5eed);
  int snr_index = seed % SweepSnrCount;
  int offset_index = (seed / SweepSnrCount) % 3;
  read_plan hit_reads[$];
  read_plan replays[$];
  asperity_t placed[$];
  int columns[$];
  int outcomes[2];
  int lost = 0;
  string offset_name = "0";
  string level;
  int fd;

  // Registers at reset but for the rate, the sync window and FE_ACQ
  packet_check.check_bits = 0;
  reset_fe_loop = 1;
  default_snr = real'(SweepSnrFirst + snr_index);
  plant.snr_db = default_snr;
  plant.freq_offset = SweepOffset[offset_index];
  for (int m = 0; m < 3; m++) begin
    relock_mean[m] = RelockLevelMean[m][snr_index][offset_index];
    relock_variance[m] = RelockLevelVariance[m][snr_index][offset_index];
    relock_bound[m] = RelockLevelBound[m][snr_index][offset_index];
  end
  if (offset_index == 1) offset_name = "+0.1%";
  if (offset_index == 2) offset_name = "-0.1%";
  level = $sformatf("%0d dB, offset %s", SweepSnrFirst + snr_index, offset_name);

  // Reads with asperities, then their replays
  foreach (SweepModes[r]) begin
    read_plan read = new_read(SweepModes[r], '{SweepLength, SweepLength});
    read.start_lag = SweepLagFirst + SweepLagSpan * draws.uniform();
    hit_reads.push_back(read);
  end
  foreach (SweepModes[r]) replays.push_back(new_read(SweepModes[r], '{SweepLength, SweepLength}));
  plant.write_media(reads);
  plant.sample_media(reads);
  foreach (hit_reads[r])
  foreach (hit_reads[r].sectors[s]) begin
    int column = SweepColumnFirst[s] +
        int'(draws.below(SweepColumnLast[s] - SweepColumnFirst[s] + 1));
    columns.push_back(column);
    placed.push_back(place_asperity(hit_reads[r].sectors[s], column, SweepAsperity, 2'b11));
  end
  foreach (reads[r]) foreach (reads[r].sectors[s]) captured[reads[r].sectors[s].tag] = {};

  fork
    capture_columns();
  join_none
  play_reads();
  foreach (hit_reads[r]) copy_read(hit_reads[r], replays[r], 1);
  write_plan();
  fork
    follow_rates();
  join_none
  drain();

  fd = $fopen({out_dir, "/relock.txt"}, "w");
  if (fd == 0) begin
    $error("cannot write %s/relock.txt", out_dir);
    errors++;
    return;
  end
  outcomes = '{0, 0};
  foreach (hit_reads[r])
  foreach (hit_reads[r].sectors[s]) begin
    int index = 2 * r + s;
    bit replay_lost;
    int outcome = judge_sweep(hit_reads[r].sectors[s], replays[r].sectors[s], placed[index],
                              columns[index], s, level, fd, replay_lost);
    outcomes[outcome]++;
    lost += int'(replay_lost);
  end
  $fclose(fd);
  $display("asperity_sweep: seed %0d, %s, %0d asperities, %0d relocked, %0d without relock, %0d replays out of lock",
           seed, level, placed.size(), outcomes[SweepRelocked], outcomes[SweepNoRelock], lost);
endtask

// Power-up from random flop contents with the reset low over one to three clock edges (set by
// the seed in srdc_tb_top). An APB read takes the first clock after the release, and a few idle
// clocks later come sectors of every mode.
localparam int ShortResetIdle = 300;

task automatic test_short_reset();
  read_plan read;
  logic [31:0] value;
  bit setup_first;
  bit no_wait;
  checker_setup();
  fork
    apb.read(RegId, value, apb_error);
    begin
      @(posedge clk);
      setup_first = psel && !penable;
      @(posedge clk);
      no_wait = psel && penable && pready;
    end
  join
  if (!setup_first || !no_wait || apb_error || value !== IdValue) begin
    $error("ID read in the first clock after reset: setup %0b, no wait %0b, PSLVERR %0b, 0x%08x",
           setup_first, no_wait, apb_error, value);
    errors++;
  end
  $display("short_reset: reset low over %0d clock edges", 1 + seed % 3);
  repeat (ShortResetIdle) @(posedge clk);

  read = new();
  read.sectors.push_back(new_sector(ModeDual, 1500));
  read.sectors.push_back(new_sector(ModeConv, 2000));
  read.sectors.push_back(new_sector(ModeSrtr, 1200));
  mark_last(read);
  reads.push_back(read);
  read = new();
  read.sectors.push_back(new_sector(ModeSrtr, 1100));
  read.sectors.push_back(new_sector(ModeDual, 1500));
  mark_last(read);
  reads.push_back(read);
  run_reads();
  read_records();
endtask

// Datapath resets that cut a bank_auto sector while it is still arriving. The output takes a few
// beats of the sector's packet and is then held, the reset is written up to 100 clocks later and
// the output released up to 300 clocks after that. Each reset waits for its flush before the next
// read's descriptor is offered. The rates are written here, because follow_rates would share the
// APB with the status polls.
localparam int CutResets = 8;
localparam int CutMinCols = 3000;
localparam int CutMaxCols = 6000;
localparam int CutGapCols = 4000;
localparam int CutResetWaitMax = 100;
localparam int CutReleaseWaitMax = 300;

task automatic wait_packet_beats(int tag, int count);
  int seen = 0;
  while (seen < count) begin
    @(posedge clk);
    if (rst_n && tvalid && tready && int'(tuser[15:0]) == tag) seen++;
  end
endtask

function automatic int columns_arrived(sector_plan sector);
  int count = 0;
  foreach (sector.col_clock[c]) if (sector.col_clock[c] <= play_clock) count++;
  return count;
endfunction

task automatic test_dp_reset_cut();
  random_source draw = new(longint'(seed) * 19 + 7);
  read_plan cut_reads[$];
  read_plan after_read;
  logic [31:0] status;
  checker_setup();
  packet_check.check_latency = 0;
  for (int r = 0; r < CutResets; r++) begin
    int mode = ((r + seed) % 2 == 0) ? ModeDual : ModeSrtr;
    read_plan read = new_read(mode, '{CutMinCols + draw.below(CutMaxCols - CutMinCols + 1)});
    read.sectors[0].bank_auto = 1;
    read.gap_cols = CutGapCols;
    cut_reads.push_back(read);
  end
  after_read = new_read(ModeDual, '{3000, 2000});
  after_read.gap_cols = CutGapCols;
  foreach (after_read.sectors[s]) after_read.sectors[s].bank_auto = 1;
  play_reads();
  for (int r = 1; r < reads.size(); r++) hold_read(reads[r]);

  foreach (cut_reads[r]) begin
    sector_plan sector = cut_reads[r].sectors[0];
    read_plan next_read = reads[r+1];
    sector_plan next = next_read.sectors[0];
    int beats = 1 + draw.below(4);
    int reset_wait = draw.below(CutResetWaitMax + 1);
    int release_wait = draw.below(CutReleaseWaitMax + 1);
    int hold_column;
    int release_column;
    wait_packet_beats(sector.tag, beats);
    sink.hold_low = 1;
    hold_column = columns_arrived(sector);
    repeat (reset_wait) @(posedge clk);
    apb.write_ok(RegCtrl, CtrlDpReset);
    packet_check.skip_limit = ctrl.accepted.items.size();
    repeat (release_wait) @(posedge clk);
    release_column = columns_arrived(sector);
    sink.hold_low = 0;
    $display(
        "dp_reset_cut: tag %0d mode %0d, output held after %0d beats at column %0d, reset %0d clocks later, released %0d clocks after it at column %0d of %0d",
        sector.tag, sector.mode, beats, hold_column, reset_wait, release_wait, release_column,
        sector.length);
    if (release_column >= sector.length) begin
      $error("tag %0d had fully arrived when the output was released", sector.tag);
      errors++;
    end

    status = StatusFlushBusy;
    while ((status & StatusFlushBusy) != 0 && play_clock < next_read.rise_clock)
      apb.read_ok(RegStatus, status);
    if ((status & StatusFlushBusy) != 0) begin
      $error("datapath reset still busy at the next read");
      errors++;
    end
    apb.write_ok(RegIntStatus, IntFlushDone);
    read_records();
    if (nco_step(next) != nco_step(sector)) apb.write_ok(RegFeNco, nco_step(next));
    if (sync_window(next) != sync_window(sector)) apb.write_ok(RegFeSyncWin, sync_window(next));
    release_read(next_read);
  end
  drain();
  read_records();

  // The cut packet keeps OVERFLOW if the output FIFO dropped columns during the hold
  foreach (cut_reads[r]) begin
    int tag = cut_reads[r].sectors[0].tag;
    int closing = packet_check.closing_status(tag);
    if ((closing & ~SectorOverflow) != SectorTruncated || packet_check.packet_columns[tag] == 0)
    begin
      $error("tag %0d cut by the reset closed with status 0x%02x after %0d columns", tag, closing,
             packet_check.packet_columns[tag]);
      errors++;
    end
  end
  foreach (after_read.sectors[s]) expect_status(after_read.sectors[s].tag, 0);
  if (packet_check.records != ctrl.accepted.items.size()) begin
    $error("%0d status records for %0d descriptors", packet_check.records,
           ctrl.accepted.items.size());
    errors++;
  end
endtask

// A read whose sector finds no descriptor by its sync deadline while the gate stays high. Its
// late descriptor and its last one come afterwards, and the gate falls k clocks after the last
// one is taken, for k from 0 to 5, which passes the clock in which that descriptor is retired.
// The next read's descriptors are queued while the gate is low and must pair with its sectors.
localparam int LastFallOffsets = 6;
localparam int LastFallDescClocks = 60;
localparam int LastFallNextClocks = 40;

int last_fall_taken[int];
int last_fall_retired[int];
int last_fall_seen[$];

task automatic watch_last_fall();
  logic gate_before = 0;
  forever begin
    @(posedge clk);
    if (!rst_n) continue;
    if (desc_valid && desc_ready) last_fall_taken[int'(desc.tag)] = play_clock;
    if (dut.u_sequencer.retire_valid_o && dut.u_sequencer.retire_ready_i)
      last_fall_retired[int'(dut.u_sequencer.retire_tag_o)] = play_clock;
    if (gate_before && !dut.u_sequencer.read_gate_i) last_fall_seen.push_back(play_clock);
    gate_before = dut.u_sequencer.read_gate_i;
  end
endtask

// Empty packet and a record with zero counters
function automatic void expect_retired(int tag, int status);
  if (!packet_check.packet_status.exists(tag) || packet_check.packet_status[tag] != status ||
      packet_check.packet_columns[tag] != 0) begin
    $error("tag %0d was not retired as an empty packet with status 0x%02x", tag, status);
    errors++;
  end
  if (!record_words.exists(tag)) begin
    $error("tag %0d has no status record", tag);
    errors++;
  end else if (int'(record_words[tag][0][23:16]) != status || record_words[tag][0][25:24] != '0 ||
               record_words[tag][StatWords-1:1] != '0) begin
    $error("record of tag %0d: STAT0 0x%08x, STAT1 0x%08x, expected status 0x%02x and no counters",
           tag, record_words[tag][0], record_words[tag][1], status);
    errors++;
  end
endfunction

function automatic void expect_full(sector_plan sector);
  int tag = sector.tag;
  if (!packet_check.packet_status.exists(tag) || packet_check.packet_status[tag] != 0 ||
      packet_check.packet_columns[tag] != sector.length) begin
    $error("tag %0d did not leave with its %0d columns and status 0", tag, sector.length);
    errors++;
  end
  if (!record_words.exists(tag)) begin
    $error("tag %0d has no status record", tag);
    errors++;
  end else if (record_words[tag][0][23:16] != 0 ||
               int'(record_words[tag][1][15:0]) != sector.length) begin
    $error("record of tag %0d: status 0x%02x and %0d columns, expected 0 and %0d", tag,
           record_words[tag][0][23:16], record_words[tag][1][15:0], sector.length);
    errors++;
  end
endfunction

task automatic test_late_last_fall();
  read_plan late_reads[$];
  read_plan next_reads[$];
  int expected_tags[$];
  logic [31:0] window;
  int deadline;
  bit crossed = 0;
  checker_setup();
  for (int k = 0; k < LastFallOffsets; k++) begin
    late_reads.push_back(new_read(ModeDual, '{1000, 100}));
    next_reads.push_back(new_read(ModeDual, '{3000, 2000}));
  end
  foreach (reads[r])
    foreach (reads[r].sectors[s]) expected_tags.push_back(reads[r].sectors[s].tag);
  window = sync_window(late_reads[0].sectors[0]);
  deadline = (int'(window[15:0]) + int'(window[31:16]) + 3) / 4;
  fork
    watch_last_fall();
    log_packets();
    count_sector_starts();
  join_none
  play_reads();

  // Late descriptor well past the deadline, the last one right behind it, then the fall
  foreach (late_reads[k]) begin
    read_plan late = late_reads[k];
    read_plan next = next_reads[k];
    int take = late.rise_clock + deadline + LastFallDescClocks;
    int fall = take + 1 + k;
    if (fall >= late.fall_clock || fall + LastFallNextClocks + 20 >= next.rise_clock)
      $fatal(1, "late read %0d: the planned fall at clock %0d does not fit its media", k, fall);
    gate_low_from(late, fall);
    foreach (ctrl.pending[p]) begin
      if (ctrl.pending[p].sector == late.sectors[0]) ctrl.pending[p].not_before = take;
      if (ctrl.pending[p].sector == next.sectors[0])
        ctrl.pending[p].not_before = fall + LastFallNextClocks;
    end
  end
  fork
    follow_rates();
    poll_records();
  join_none
  drain();
  polling = 0;
  repeat (200) @(posedge clk);
  read_records();

  // Each fall against the handshake and the retire of the last descriptor
  foreach (late_reads[k]) begin
    int late_tag = late_reads[k].sectors[0].tag;
    int rest_tag = late_reads[k].sectors[1].tag;
    int fall = late_reads[k].fall_clock;
    int seen = -1;
    if (!last_fall_taken.exists(late_tag) || !last_fall_taken.exists(rest_tag) ||
        last_fall_taken[late_tag] != fall - k - 1 || last_fall_taken[rest_tag] != fall - k) begin
      $error("late read %0d: tags %0d and %0d not taken in clocks %0d and %0d", k, late_tag,
             rest_tag, fall - k - 1, fall - k);
      errors++;
      continue;
    end
    foreach (last_fall_seen[i])
    if (seen < 0 && last_fall_seen[i] >= fall) seen = last_fall_seen[i];
    if (seen < 0 || !last_fall_retired.exists(rest_tag)) begin
      $error("late read %0d: no gate fall or no retire of tag %0d at the sequencer", k, rest_tag);
      errors++;
      continue;
    end
    $display("late_last_fall: k %0d, tag %0d taken in clock %0d, retired +%0d, gate low +%0d",
             k, rest_tag, fall - k, last_fall_retired[rest_tag] - (fall - k), seen - (fall - k));
    if (seen == last_fall_retired[rest_tag]) crossed = 1;
  end
  if (!crossed) begin
    $error("no gate fall reached the sequencer in the clock of a last descriptor's retire");
    errors++;
  end

  // Outcome of every descriptor, and the order of the packets and of the records
  foreach (late_reads[k]) begin
    expect_retired(late_reads[k].sectors[0].tag, SectorDescLate);
    expect_retired(late_reads[k].sectors[1].tag, SectorAbandoned);
    foreach (next_reads[k].sectors[s]) expect_full(next_reads[k].sectors[s]);
  end
  if (left_tags != expected_tags) begin
    $error("%0d packets leave out of descriptor order", left_tags.size());
    errors++;
  end
  if (record_tags != expected_tags) begin
    $error("%0d status records out of descriptor order", record_tags.size());
    errors++;
  end
  if (sector_starts != 3 * LastFallOffsets) begin
    $error("%0d sector starts, expected one per late read and two per next read", sector_starts);
    errors++;
  end
endtask

task automatic run_test();
  void'($value$plusargs("bank=%d", default_bank));
  mode_bank = '{default_bank, default_bank, default_bank};
  void'($value$plusargs("bank_conv=%d", mode_bank[ModeConv]));
  void'($value$plusargs("bank_srtr=%d", mode_bank[ModeSrtr]));
  void'($value$plusargs("bank_dual=%d", mode_bank[ModeDual]));
  void'($value$plusargs("snr=%f", default_snr));
  plant.snr_db = default_snr;
  if ($value$plusargs("freq_ppm=%d", freq_ppm)) plant.freq_offset = real'(freq_ppm) * 1.0e-6;
  plant.preamble_len = preamble_len;
  plant.sync_pattern = SyncPattern;
  plant.start_lag = StartLagSamples - GateLeadSamples;
  case (test_name)
    "smoke": test_smoke();
    "smoke_conv": test_smoke_mode(ModeConv);
    "smoke_srtr": test_smoke_mode(ModeSrtr);
    "back_to_back": test_back_to_back();
    "lengths": test_lengths();
    "gate_fall": test_gate_fall();
    "ready_hold": test_ready_hold();
    "short_sectors": begin
      preamble_len = MinPreambleLen;
      plant.preamble_len = preamble_len;
      test_short_sectors();
    end
    "min_sectors": begin
      preamble_len = MinPreambleLen;
      plant.preamble_len = preamble_len;
      test_min_sectors();
    end
    "sync_miss": test_sync_miss();
    "no_desc": test_no_desc();
    "late_desc": test_late_desc();
    "swap_every": test_swap_every();
    "asperity": test_asperity();
    "asperity_overlap": test_asperity_overlap();
    "asperity_relock": test_asperity_relock();
    "asperity_relock_all": begin
      default_snr  = 18.0;
      plant.snr_db = default_snr;
      test_asperity_relock_all();
    end
    "lock_hold": test_lock_hold();
    "registers": test_registers();
    "hw_reset": test_hw_reset();
    "dp_reset": test_dp_reset();
    "dp_reset_late": test_dp_reset_late();
    "wait_kill": test_wait_kill();
    "dp_reset_overflow": test_dp_reset_overflow();
    "empty_flood": test_empty_flood();
    "counter_hold": test_counter_hold();
    "eq_overflow": begin
      preamble_len = MinPreambleLen;
      plant.preamble_len = preamble_len;
      test_eq_overflow();
    end
    "throughput": test_throughput();
    "lms": test_lms();
    "slip": test_slip();
    "offset_switch": test_offset_switch(ModeDual);
    "offset_directed": test_offset_directed(ModeDual);
    "offset_track": test_offset_track(ModeDual);
    "offset_switch_srtr": test_offset_switch(ModeSrtr);
    "offset_directed_srtr": test_offset_directed(ModeSrtr);
    "offset_track_srtr": test_offset_track(ModeSrtr);
    "mode_change": test_mode_change();
    "slots_full": test_slots_full();
    "gate_fall_early": test_gate_fall_early();
    "gain_loop": test_gain_loop();
    "eq_cut_auto": test_eq_cut_auto();
    "desc_stall": test_desc_stall();
    "gate_fall_end": test_gate_fall_end();
    "pair_lost": test_pair_lost();
    "pair_lost_flush": test_pair_lost_flush();
    "miss_cascade": test_miss_cascade();
    "obuf_hold": test_obuf_hold();
    "abort_before_run": test_abort_before_run();
    "mode3_offset": test_mode3_offset();
    "asperity_sweep": test_asperity_sweep();
    "short_reset": test_short_reset();
    "dp_reset_cut": test_dp_reset_cut();
    "late_last_fall": test_late_last_fall();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
endtask
