// Register programming, included in srdc_tb_top

bit apb_error;
int record_slips[int];
logic [StatWords-1:0][31:0] record_words[int];
int record_tags[$];  // in the order read
int refused_writes;
logic [31:0] fe_loop_setting = FeLoopValue;
// Leaves FE_SYNC_WIN at its reset value instead of the window around the testbench's mark
bit reset_sync_window;
// Leaves FE_LOOP at its reset value, with the baseline and gain loops running
bit reset_fe_loop;
localparam int ShadowWaitLimit = 20000;

// ADC samples per recovered sample, LSB 2^-22
function automatic logic [31:0] nco_step(sector_plan sector);
  real samples_per_col = (sector.mode == ModeSrtr) ? 2.0 : 1.0;
  return 32'(longint'(AdcRate / (sector.rate * samples_per_col) * 4194304.0 + 0.5));
endfunction

// Window around the last mark bit, in samples from the sector start
function automatic logic [31:0] sync_window(sector_plan sector);
  real centre = real'(preamble_len + 15) * AdcRate / sector.rate - StartLagSamples;
  int  first = int'(centre) - SyncWindowEarly;
  if (first < 64) first = 64;
  return {16'(int'(centre) + SyncWindowLate - first), 16'(first)};
endfunction

task automatic setup_registers();
  sector_plan first = reads[0].sectors[0];
  logic [31:0] fe_loop = fe_loop_setting;
  int det_lms = 1;
  void'($value$plusargs("fe_loop=%h", fe_loop));
  if (!reset_fe_loop) apb.write_ok(RegFeLoop, fe_loop);
  apb.write_ok(RegFeNco, nco_step(first));
  apb.write_ok(RegFeAcq, {16'(preamble_len), 16'(AcqLen)});
  apb.write_ok(RegFeSync, {16'hffff, SyncPattern});
  if (!reset_sync_window) apb.write_ok(RegFeSyncWin, sync_window(first));
  void'($value$plusargs("det_lms=%d", det_lms));
  apb.write_ok(RegDet, 32'(LlrShift) | (32'(det_lms & 1) << 8));
  load_shadow(bank_script);
  load_thresholds();
  request_swap();
endtask

// Estimator words of the threshold table, one "word data_hex" line each
task automatic load_thresholds();
  string path;
  int fd;
  int word;
  logic [31:0] data;
  if (!$value$plusargs("thr=%s", path)) return;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $error("cannot read threshold script '%s'", path);
    errors++;
    return;
  end
  while ($fscanf(fd, "%d %h", word, data) == 2) apb.write_ok(ThrBase + 16'(4 * word), data);
  $fclose(fd);
endtask

// Bank script lines: entry word data_hex. Refused writes are retried until the deadline.
task automatic load_shadow_entries(string path, int only_entry, int deadline, output bit done);
  int fd = $fopen(path, "r");
  int entry;
  int word;
  logic [31:0] data;
  logic [15:0] addr;
  done = 0;
  if (path == "" || fd == 0) begin
    $error("cannot read bank script '%s'", path);
    errors++;
    return;
  end
  while ($fscanf(
      fd, "%d %d %h", entry, word, data
  ) == 3) begin
    if (only_entry >= 0 && entry != only_entry) continue;
    addr = BankBase + 16'(entry * BankEntryStride + word * 4);
    apb.write(addr, data, apb_error);
    while (apb_error && play_clock < deadline) begin
      refused_writes++;
      repeat (20) @(posedge clk);
      apb.write(addr, data, apb_error);
    end
    if (apb_error) begin
      $fclose(fd);
      return;
    end
  end
  $fclose(fd);
  done = 1;
endtask

task automatic load_shadow(string path);
  bit done;
  load_shadow_entries(path, -1, play_clock + ShadowWaitLimit, done);
  if (!done) begin
    $error("bank table load refused for %0d clocks", ShadowWaitLimit);
    errors++;
  end
endtask

// Pops every record of the status FIFO, logs it and hands it to the packet checker
task automatic read_records();
  logic [31:0] level_word;
  logic [31:0] words[StatWords];
  logic [StatWords-1:0][31:0] record;
  int level;
  int tag;
  int status;
  apb.read_ok(RegStatus, level_word);
  level = int'(level_word[StatusLevelLsb+:5]);
  repeat (level) begin
    for (int w = 0; w < StatWords; w++) apb.read_ok(RegStat0 + 16'(4 * w), words[w]);
    if (!words[0][StatValidBit]) begin
      $error("status FIFO level %0d, but STAT0 holds no record", level);
      errors++;
      break;
    end
    tag = int'(words[0][15:0]);
    status = int'(words[0][23:16]);
    if ((status & SectorFlushed) != 0 && (words[0][30:24] != 0 || words[1] != 0 || words[2] != 0 ||
        words[3] != 0 || words[4] != 0 || words[5] != 0 || words[6] != 0)) begin
      $error("FLUSHED record of tag %0d has counters set", tag);
      errors++;
    end
    $fwrite(records_fd, "%0d %0d %0d %08x %08x %08x %08x %08x\n", tag, status, words[1][15:0],
            words[2], words[3], words[4], words[5], words[6]);
    record_slips[tag] = int'(words[2][15:0]);
    for (int w = 0; w < StatWords; w++) record[w] = words[w];
    record_words[tag] = record;
    record_tags.push_back(tag);
    packet_check.note_record(tag, status, int'(words[1][15:0]));
  end
endtask

task automatic request_swap();
  apb.write_ok(RegCtrl, CtrlSwap);
endtask

// Rewrites the rate settings during a sector whose successor runs at another rate
task automatic follow_rates();
  sector_plan previous = null;
  foreach (reads[r])
    foreach (reads[r].sectors[s]) begin
      sector_plan sector = reads[r].sectors[s];
      if (previous != null && (nco_step(
              sector
          ) != nco_step(
              previous
          ) || sync_window(
              sector
          ) != sync_window(
              previous
          ))) begin
        wait_play_clock(previous.start_clock + 40);
        apb.write_ok(RegFeNco, nco_step(sector));
        if (!reset_sync_window) apb.write_ok(RegFeSyncWin, sync_window(sector));
      end
      previous = sector;
    end
endtask

// Reset values, read-write bits, refused accesses, a table word and a narrow write
task automatic test_registers();
  int fd;
  string line;
  string kind;
  logic [15:0] addr;
  logic [31:0] reset_value;
  logic [31:0] writable;
  logic [31:0] value;
  string regs_path;
  int checked = 0;
  if (!$value$plusargs("regs=%s", regs_path)) regs_path = "";
  fd = $fopen(regs_path, "r");
  if (fd == 0) begin
    $error("cannot read register list '%s'", regs_path);
    errors++;
    return;
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    if ($sscanf(line, "%s %h %h %h", kind, addr, reset_value, writable) < 2 || kind[0] == "#")
      continue;
    checked++;
    case (kind)
      "reg": begin
        apb.read_ok(addr, value);
        if (value !== reset_value) begin
          $error("register 0x%04x resets to 0x%08x, expected 0x%08x", addr, value, reset_value);
          errors++;
        end
        if (writable != 0) begin
          apb.write_ok(addr, reset_value ^ writable);
          apb.read_ok(addr, value);
          if (value !== (reset_value ^ writable)) begin
            $error("register 0x%04x reads 0x%08x after writing 0x%08x", addr, value,
                   reset_value ^ writable);
            errors++;
          end
          apb.write_ok(addr, reset_value);
        end
      end
      "ro": begin
        apb.read_ok(addr, reset_value);
        apb.write(addr, ~reset_value, apb_error);
        apb.read_ok(addr, value);
        if (!apb_error || value !== reset_value) begin
          $error("write to read-only 0x%04x: PSLVERR %0b, reads 0x%08x after", addr, apb_error,
                 value);
          errors++;
        end
      end
      "unmapped": begin
        apb.read(addr, value, apb_error);
        if (!apb_error || value !== 0) begin
          $error("read of unmapped 0x%04x: PSLVERR %0b data 0x%08x", addr, apb_error, value);
          errors++;
        end
        apb.write(addr, 32'hffff_ffff, apb_error);
        if (!apb_error) begin
          $error("write to unmapped 0x%04x not refused", addr);
          errors++;
        end
      end
      default: begin
        $error("register list line not understood: %s", line);
        errors++;
      end
    endcase
  end
  $fclose(fd);
  if (checked == 0) begin
    $error("register list '%s' is empty", regs_path);
    errors++;
  end

  // Shadow bank word, and a write without every strobe
  apb.write_ok(BankBase + 16'h0084, 32'h0155_02aa);
  apb.read_ok(BankBase + 16'h0084, value);
  if (value !== 32'h0155_02aa) begin
    $error("bank word reads 0x%08x after writing 0x015502aa", value);
    errors++;
  end
  apb.strobe = 4'b0011;
  apb.write(RegFeNco, 32'h0012_3456, apb_error);
  apb.strobe = 4'b1111;
  apb.read_ok(RegFeNco, value);
  if (!apb_error || value !== 32'h0040_0000) begin
    $error("narrow write: PSLVERR %0b, FE_NCO reads 0x%08x", apb_error, value);
    errors++;
  end
endtask
