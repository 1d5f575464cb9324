// Timing-recovery testbench with a synthetic plant and a sequencer stand-in
module srdc_timing_tb;
  import srdc_pkg::*;
  import srdc_fe_pkg::*;

  localparam int unsigned MaxSectors = 32;
  localparam int unsigned MaxSyms = 1 << 18;
  localparam int unsigned MaxCols = 8192;
  localparam real AdcGain = srdc_tb_pkg::AdcGain;

  // Sector as the test defines it
  typedef struct {
    mode_e mode;
    int length;
    int preamble;
    int gap;
    bit back_to_back;
    bit has_slot;
    int tag;
    int ctx_delay;
    int abort_at;
    bit destroy_mark;
    bit retire_after;
    int flush_at;
    int reset_at;
    bit abort_late;
    bit retire_wait;
    int restart_gap;
    fe_cfg_t cfg;
  } sector_t;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // Ports
  logic flush_i = 1'b0;
  logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_r0_i, afe_r1_i;
  logic sec_start_i = 1'b0;
  logic sec_first_i = 1'b0;
  logic sec_ctx_valid_i = 1'b0;
  ctx_t sec_ctx_i = '0;
  logic sec_has_slot_i = 1'b0;
  logic [SlotW-1:0] sec_slot_i = '0;
  logic [TagW-1:0] sec_tag_i = '0;
  status_t sec_status_i = '0;
  logic sec_abort_i = 1'b0;
  logic sec_end_o;
  logic retire_valid_i = 1'b0;
  logic retire_ready_o;
  logic [TagW-1:0] retire_tag_i = '0;
  status_t retire_status_i = '0;
  logic fe_valid_o;
  fe_beat_t fe_beat_o;
  logic erase_inc_o;
  logic [SlotW-1:0] erase_slot_o;
  logic [NcolW-1:0] erase_cols_o;
  logic slip_o;
  logic [SlotW-1:0] slip_slot_o;
  logic sync_o;
  logic sync_found_o;
  logic [SlotW-1:0] sync_slot_o;

  srdc_frontend dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .afe_r0_i       (afe_r0_i),
      .afe_r1_i       (afe_r1_i),
      .sec_start_i    (sec_start_i),
      .sec_first_i    (sec_first_i),
      .sec_ctx_valid_i(sec_ctx_valid_i),
      .sec_ctx_i      (sec_ctx_i),
      .sec_has_slot_i (sec_has_slot_i),
      .sec_slot_i     (sec_slot_i),
      .sec_tag_i      (sec_tag_i),
      .sec_status_i   (sec_status_i),
      .sec_abort_i    (sec_abort_i),
      .sec_end_o      (sec_end_o),
      .retire_valid_i (retire_valid_i),
      .retire_ready_o (retire_ready_o),
      .retire_tag_i   (retire_tag_i),
      .retire_status_i(retire_status_i),
      .fe_valid_o     (fe_valid_o),
      .fe_beat_o      (fe_beat_o),
      .erase_inc_o    (erase_inc_o),
      .erase_slot_o   (erase_slot_o),
      .erase_cols_o   (erase_cols_o),
      .slip_o         (slip_o),
      .slip_slot_o    (slip_slot_o),
      .sync_o         (sync_o),
      .sync_found_o   (sync_found_o),
      .sync_slot_o    (sync_slot_o)
  );

  // Test setup
  string test_name;
  int seed;
  string dump_dir;
  sector_t sectors[MaxSectors];
  int num_sectors;
  real freq_offset;
  real pulse_pw50;
  real noise_sigma;
  real crosstalk;
  real r1_delay;
  int phase_step_clk;
  real phase_step;
  int asp_clk;
  int asp_reader;
  int asp_len;
  int errors;

  // Media symbols of both readers, one per recovered sample
  real sym0[MaxSyms];
  real sym1[MaxSyms];
  real sym_time[MaxSyms];
  real sym_width[MaxSyms];
  int num_syms;
  int media_start[MaxSectors];
  int data_start[MaxSectors];
  byte bits0[MaxSectors][MaxCols];
  byte bits1[MaxSectors][MaxCols];

  function automatic fe_cfg_t default_cfg(mode_e mode);
    fe_cfg_t cfg;
    cfg = '0;
    cfg.bl_shift = 4'd6;
    cfg.gain_shift = 4'd0;
    cfg.gain_init = 8'd64;
    cfg.asym = 8'sd0;
    cfg.ta_thresh = 8'd96;
    cfg.ta_shift = 4'd4;
    cfg.guard = 8'd8;
    cfg.nco_step = (mode == ModeSrtr) ? 24'h42_C859 : 24'h4C_CCCD;
    cfg.acq_kp_shift = 4'd7;
    cfg.acq_ki_shift = 4'd7;
    cfg.trk_kp_shift = 4'd6;
    cfg.trk_ki_shift = 4'd7;
    cfg.acq_len = 16'd64;
    cfg.preamble_len = 16'd300;
    cfg.sync_pattern = 16'hA3C5;
    cfg.sync_mask = 16'hFFFF;
    cfg.sync_tol = 4'd1;
    cfg.sync_win_start = 16'd160;
    cfg.sync_win_len = 16'd400;
    cfg.r1_phase = 8'd0;
    cfg.slip_thresh = 8'd50;
    cfg.slip_len = 8'd10;
    return cfg;
  endfunction

  function automatic sector_t new_sector(mode_e mode, int length, int tag);
    sector_t s;
    s.mode = mode;
    s.length = length;
    s.preamble = 300;
    s.gap = 0;
    s.back_to_back = 1'b1;
    s.has_slot = 1'b1;
    s.tag = tag;
    s.ctx_delay = 0;
    s.abort_at = -1;
    s.destroy_mark = 1'b0;
    s.retire_after = 1'b0;
    s.flush_at = -1;
    s.reset_at = -1;
    s.abort_late = 1'b0;
    s.retire_wait = 1'b0;
    s.restart_gap = AbortGap;
    s.cfg = default_cfg(mode);
    return s;
  endfunction

  // Sync window around the mark as seen from the sector start
  function automatic void place_window(int idx, int lag_clocks);
    real samples_per_col;
    int  spc;
    int  mark_end;
    spc = (sectors[idx].mode == ModeSrtr) ? 2 : 1;
    samples_per_col = real'(sectors[idx].cfg.nco_step) / real'(1 << PhaseFrac) * spc;
    mark_end = int'((sectors[idx].preamble + 16) * samples_per_col) - 4 * lag_clocks;
    sectors[idx].cfg.preamble_len = 16'(sectors[idx].preamble);
    sectors[idx].cfg.sync_win_start = 16'((mark_end - 120 < 64) ? 64 : mark_end - 120);
    sectors[idx].cfg.sync_win_len = 16'(240);
  endfunction

  // Random sources of the testbench's own. Verilator's optimised build folds repeated $urandom
  // calls into one, so the plain and coverage builds drew different media for the same seed.
  srdc_tb_pkg::random_source rand_media;
  srdc_tb_pkg::random_source rand_noise;

  function automatic real sign_of(bit value);
    return value ? 1.0 : -1.0;
  endfunction

  // Pulse behind the top-level plant's anti-aliasing filter, one shape per symbol width. A
  // symbol stands in for a bit cell of the top-level media, so the width sets the cell rate.
  srdc_tb_pkg::pulse_shape shapes[int];
  srdc_tb_pkg::pulse_shape sym_shape[MaxSyms];

  function automatic srdc_tb_pkg::pulse_shape shape_for(real width);
    int key;
    key = int'(width * 1.0e6);
    if (!shapes.exists(key)) begin
      shapes[key] = new(srdc_tb_pkg::AdcRate / width, pulse_pw50 * srdc_tb_pkg::BitPitch);
    end
    return shapes[key];
  endfunction

  function automatic real pulse(int symbol, real offset);
    return sym_shape[symbol].at(offset / sym_width[symbol] * srdc_tb_pkg::BitPitch);
  endfunction

  // Lead-in, then every sector after its gap
  function automatic real symbol_step(int s);
    return real'(sectors[s].cfg.nco_step) / real'(1 << PhaseFrac) * (1.0 + freq_offset);
  endfunction

  task automatic build_media();
    int  pos;
    real t;
    pos = 0;
    for (int i = 0; i < 64; i++) begin
      sym0[pos] = sign_of(rand_media.coin());
      sym1[pos] = sign_of(rand_media.coin());
      pos++;
    end
    for (int s = 0; s < num_sectors; s++) begin
      int spc;
      int cols;
      spc = (sectors[s].mode == ModeSrtr) ? 2 : 1;
      for (int g = 0; g < sectors[s].gap; g++) begin
        sym0[pos] = sign_of(rand_media.coin());
        sym1[pos] = sign_of(rand_media.coin());
        pos++;
      end
      media_start[s] = pos;
      cols = sectors[s].preamble + 16 + sectors[s].length;
      if (sectors[s].flush_at >= 0 || sectors[s].reset_at >= 0) begin
        // A sector cut by a reset ends on the media where the next one starts
        int cut_at;
        cut_at = (sectors[s].flush_at >= 0) ? sectors[s].flush_at : sectors[s].reset_at;
        cols   = int'(real'(4 * (cut_at + 3)) / symbol_step(s)) / spc;
      end
      for (int c = 0; c < cols; c++) begin
        int a0, a1;
        int d;
        d = c - sectors[s].preamble - 16;
        if (c < sectors[s].preamble) begin
          a0 = ((c % 4) < 2) ? 1 : 0;
          a1 = a0;
        end else if (d < 0) begin
          a0 = int'(sectors[s].cfg.sync_pattern[15-(c-sectors[s].preamble)]);
          if (sectors[s].destroy_mark) begin
            a0 = ((c % 4) < 2) ? 1 : 0;
          end
          a1 = a0;
        end else begin
          a0 = int'(rand_media.coin());
          a1 = int'(rand_media.coin());
          bits0[s][d] = byte'(a0);
          bits1[s][d] = byte'(a1);
        end
        if (d == 0) begin
          data_start[s] = pos;
        end
        if (sectors[s].mode == ModeSrtr) begin
          sym0[pos] = a0 ? 1.0 : -1.0;
          sym1[pos] = 0.0;
          pos++;
          sym0[pos] = a1 ? 1.0 : -1.0;
          sym1[pos] = 0.0;
          pos++;
        end else if (sectors[s].mode == ModeDual) begin
          sym0[pos] = (a0 ? 1.0 : -1.0) + crosstalk * (a1 ? 1.0 : -1.0);
          sym1[pos] = (a1 ? 1.0 : -1.0) + crosstalk * (a0 ? 1.0 : -1.0);
          pos++;
        end else begin
          sym0[pos] = a0 ? 1.0 : -1.0;
          sym1[pos] = (a1 ? 1.0 : -1.0);
          pos++;
        end
      end
    end
    for (int i = 0; i < 2048; i++) begin
      sym0[pos] = sign_of(rand_media.coin());
      sym1[pos] = sign_of(rand_media.coin());
      pos++;
    end
    num_syms = pos;

    // Symbol times in ADC samples, each sector at its own rate
    t = 64.0 * symbol_step(0) * -1.0;
    for (int s = 0, i = 0; i < num_syms; i++) begin
      while (s + 1 < num_sectors && i >= media_start[s+1] - sectors[s+1].gap) s++;
      sym_width[i] = symbol_step(s);
      sym_shape[i] = shape_for(sym_width[i]);
      sym_time[i]  = t;
      t += sym_width[i];
    end
  endtask

  // ADC sample at media time n plus the phase offset
  longint adc_index;
  real phase_now;

  int sym_lo;

  // Sawtooth of SawPeriod samples from -SawLow to SawHigh, rising in sector 0 and falling after
  localparam int SawPeriod = 16;
  localparam real SawHigh = 90.0;
  localparam real SawLow = 10.0;
  bit sawtooth;
  bit saw_falling;

  function automatic byte adc_sample(real t, int reader, longint n);
    real acc;
    int  value;
    if (sawtooth) begin
      int k;
      k = int'(n % SawPeriod);
      if (saw_falling) k = SawPeriod - 1 - k;
      return byte'(int'(-SawLow + (SawHigh + SawLow) * real'(k) / real'(SawPeriod - 1)));
    end
    acc = 0.0;
    while (sym_lo + 1 < num_syms && sym_time[sym_lo] < t - 8.0) sym_lo++;
    for (int i = sym_lo; i < num_syms && sym_time[i] < t + 8.0; i++) begin
      acc += ((reader == 0) ? sym0[i] : sym1[i]) * pulse(i, t - sym_time[i]);
    end
    acc = acc * AdcGain + noise_sigma * rand_noise.gauss();
    if (asp_clk >= 0 && reader == asp_reader && n >= 4 * longint'(asp_clk) &&
        n < 4 * longint'(asp_clk) + longint'(asp_len)) begin
      acc += 220.0 * $exp(-real'(n - 4 * longint'(asp_clk)) / real'(asp_len));
    end
    value = int'(acc);
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return byte'(value);
  endfunction

  // Plant runs on the falling edge so inputs are stable at the rising edge
  longint clk_count;
  int afe_fd;

  always @(negedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      real t;
      t = real'(adc_index) + phase_now;
      afe_r0_i[i] <= adc_sample(t, 0, adc_index);
      afe_r1_i[i] <= adc_sample(t - r1_delay, 1, adc_index);
      adc_index++;
    end
    if (phase_step_clk >= 0 && clk_count == longint'(phase_step_clk)) begin
      phase_now += phase_step;
    end
  end

  // Media time of the first sample of the next clock
  function automatic real media_time_next();
    return real'(adc_index) + phase_now;
  endfunction

  // Per-sector results
  int beats_seen[MaxSectors];
  int cols_seen[MaxSectors];
  int sign_errs[MaxSectors];
  int late_errs[MaxSectors];
  int lane_checked[MaxSectors];
  bit closed_seen[MaxSectors];
  longint abort_clk[MaxSectors];
  status_t status_seen[MaxSectors];
  bit empty_seen[MaxSectors];
  bit hist_ok[MaxSectors];
  int sync_seen[MaxSectors];
  bit cut[MaxSectors];
  bit sync_found_seen[MaxSectors];
  longint start_clk[MaxSectors];
  longint end_clk[MaxSectors];
  int slips_seen[MaxSectors];
  int erased_seen[MaxSectors];
  int out_sector;
  int retire_beats;
  int sync_lanes[4];
  int freeze_clocks;
  int clamp_clocks;
  int queue_peak;
  int integ_top_clocks;
  int integ_bottom_clocks;
  int rtl_fd;
  int step_fd;
  int dbg_fd;

  // A sector aborted in or before the clock its context becomes valid has no packet
  function automatic bit paired(int s);
    return sectors[s].abort_at < 0 || sectors[s].abort_at > sectors[s].ctx_delay;
  endfunction

  // Sector clock of the run start, at least 16 clocks after the most recent abort. A reset
  // forgets the aborts before it.
  function automatic longint run_clock(int s);
    longint qv;
    qv = longint'(sectors[s].ctx_delay);
    for (int k = 0; k < s; k++) begin
      if (sectors[k].flush_at >= 0 || sectors[k].reset_at >= 0) begin
        qv = longint'(sectors[s].ctx_delay);
      end else if (abort_clk[k] >= 0 && abort_clk[k] + AbortGap - start_clk[s] > qv) begin
        qv = abort_clk[k] + AbortGap - start_clk[s];
      end
    end
    return qv;
  endfunction

  // Paired, but aborted before its run starts
  function automatic bit aborted_idle(int s);
    return paired(s) && sectors[s].abort_at >= 0 && longint'(sectors[s].abort_at) <= run_clock(s);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      clk_count <= clk_count + 1;
      if (step_fd != 0) begin
        $fwrite(step_fd, "%0d %0d\n", clk_count, dut.u_timing.step_loop[1]);
      end
      if (afe_fd != 0) begin
        for (int i = 0; i < SamplesPerClk; i++) begin
          $fwrite(afe_fd, "%0d ", int'($signed(afe_r0_i[i])));
        end
        for (int i = 0; i < SamplesPerClk; i++) begin
          $fwrite(afe_fd, "%0d ", int'($signed(afe_r1_i[i])));
        end
        $fwrite(afe_fd, "\n");
      end
      if (dbg_fd != 0) begin
        $fwrite(dbg_fd, "z %0d", clk_count);
        for (int i = 0; i < SamplesPerClk; i++) $fwrite(dbg_fd, " %0d", int'(dut.z0[i]));
        $fwrite(dbg_fd, " nco %0d %0d", dut.u_timing.valid_b, dut.u_timing.kbase_b);
        for (int i = 0; i < SamplesPerClk; i++) begin
          $fwrite(dbg_fd, " %0d %0d", dut.u_timing.pos0_b[i], dut.u_timing.mu0_b[i]);
        end
        $fwrite(dbg_fd, " y %0d", dut.u_timing.valid_y);
        for (int i = 0; i < SamplesPerClk; i++) $fwrite(dbg_fd, " %0d", int'(dut.u_timing.y0_y[i]));
        $fwrite(dbg_fd, " step %0d loop %0d %0d %0d %0d %0d", dut.u_timing.step_loop[1],
                dut.u_timing.u_loop.prop_q, dut.u_timing.u_loop.live_q, dut.u_timing.u_loop.first_q,
                dut.u_timing.u_loop.integ_q, dut.u_timing.u_loop.step_sum_q);
        $fwrite(dbg_fd, " slip %0d %0d %0d %0d %0d %0d %0d\n", dut.u_timing.u_loop.excess_use,
                dut.u_timing.u_loop.dev_use, dut.u_timing.u_loop.diff_use,
                dut.u_timing.u_loop.trend_use, dut.u_timing.u_loop.slip_count_q,
                dut.u_timing.u_loop.armed_use, dut.u_timing.u_loop.slip_d);
      end
      if (dut.ing_freeze) freeze_clocks++;
      if (int'(dut.u_timing.u_asm.queue_count) > queue_peak) begin
        queue_peak = int'(dut.u_timing.u_asm.queue_count);
      end
      if ($signed(dut.u_timing.u_loop.step_sum_q) < $signed(28'(1 << PhaseFrac))) clamp_clocks++;
      if ($signed(dut.u_timing.u_loop.integ_q) == (1 <<< (IntegW - 1)) - 1) integ_top_clocks++;
      if ($signed(dut.u_timing.u_loop.integ_q) == -(1 <<< (IntegW - 1))) integ_bottom_clocks++;
      if (sec_start_i) start_clk[cur_sector] = clk_count;
      if (sec_end_o) end_clk[cur_sector] = clk_count;
      if (sec_abort_i) begin
        end_clk[cur_sector]   = -1;
        abort_clk[cur_sector] = clk_count;
      end
      if (dut.u_timing.u_sync.any_match && !dut.u_timing.u_sync.seen) begin
        sync_lanes[dut.u_timing.u_sync.lane]++;
      end
    end
  end

  // Beat checker, sectors leave in order
  always @(posedge clk_i) begin
    if (rst_ni && fe_valid_o) begin
      fe_beat_t b;
      b = fe_beat_o;
      while (out_sector < num_sectors && !paired(out_sector)) out_sector++;
      if (b.empty && !b.has_slot && int'(b.tag) >= 16'hF000) begin
        int after;
        // A retire offered after sector s leaves behind it, one offered while s waits ahead of it
        after = int'(b.tag[7:0]) + ((b.tag[11:8] == 4'h0) ? 1 : 0);
        retire_beats++;
        if (out_sector < num_sectors && beats_seen[out_sector] != 0) begin
          $display("ERROR: retire beat inside sector %0d", out_sector);
          errors++;
        end
        for (int k = 0; k < num_sectors; k++) begin
          if (paired(k) && !cut[k] && (k < after) != closed_seen[k]) begin
            $display("ERROR: retire %0h out of order with sector %0d", b.tag, k);
            errors++;
          end
        end
      end else if (out_sector >= num_sectors) begin
        $display("ERROR: beat after the last sector");
        errors++;
      end else begin
        int s;
        s = out_sector;
        if (int'(b.tag) != sectors[s].tag) begin
          $display("ERROR: sector %0d tag %0h, expected %0h", s, b.tag, sectors[s].tag);
          errors++;
        end
        if (rtl_fd != 0) begin
          $fwrite(rtl_fd, "beat %0d %0d %0d %0d %0d %0d %0d", s, b.hist, b.sos, b.eos, b.empty,
                  b.ncol, b.status);
          for (int i = 0; i < ColsPerBeat; i++) begin
            int lane0, lane1;
            lane0 = int'(b.col[i].lane0);
            lane1 = int'(b.col[i].lane1);
            $fwrite(rtl_fd, " %0d %0d %0d", lane0, lane1, b.col[i].erase);
          end
          $fwrite(rtl_fd, "\n");
        end
        if (b.empty) begin
          empty_seen[s]  = 1'b1;
          status_seen[s] = b.status;
          closed_seen[s] = 1'b1;
          if (!(b.sos && b.eos && b.ncol == 0)) begin
            $display("ERROR: sector %0d empty beat malformed", s);
            errors++;
          end
          out_sector++;
        end else begin
          if (beats_seen[s] < 2 && !b.hist) begin
            $display("ERROR: sector %0d beat %0d should be history", s, beats_seen[s]);
            errors++;
          end
          if (beats_seen[s] == 2 && !b.sos) begin
            $display("ERROR: sector %0d first data beat without sos", s);
            errors++;
          end
          if (!b.hist) begin
            for (int i = 0; i < int'(b.ncol); i++) begin
              int c;
              c = cols_seen[s] + i;
              if (c >= 64 && c < MaxCols && !b.col[i].erase) begin
                lane_checked[s]++;
                if ((b.col[i].lane0 >= 0) != (bits0[s][c] != 0)) begin
                  sign_errs[s]++;
                  if (c >= sectors[s].length - 250) late_errs[s]++;
                end
                if (sectors[s].mode != ModeConv) begin
                  lane_checked[s]++;
                  if ((b.col[i].lane1 >= 0) != (bits1[s][c] != 0)) begin
                    sign_errs[s]++;
                    if (c >= sectors[s].length - 250) late_errs[s]++;
                  end
                end
              end
            end
            cols_seen[s] += int'(b.ncol);
          end else if (b.ncol != 4) begin
            $display("ERROR: sector %0d history beat with %0d columns", s, b.ncol);
            errors++;
          end
          beats_seen[s]++;
          if (b.eos) begin
            status_seen[s] = b.status;
            closed_seen[s] = 1'b1;
            out_sector++;
          end else if (b.ncol != 4) begin
            $display("ERROR: sector %0d short beat before eos", s);
            errors++;
          end
        end
      end
    end
  end

  // Sequencer stand-in
  int cur_sector;
  bit in_sector;
  bit retire_taken;

  always @(posedge clk_i) begin
    if (rst_ni && in_sector) begin
      if (sync_o) begin
        sync_seen[cur_sector]++;
        sync_found_seen[cur_sector] = sync_found_o;
      end
      if (slip_o) slips_seen[cur_sector]++;
      if (erase_inc_o) erased_seen[cur_sector] += int'(erase_cols_o);
    end
  end

  task automatic run_sectors();
    for (int s = 0; s < num_sectors; s++) begin
      int spc;
      spc = (sectors[s].mode == ModeSrtr) ? 2 : 1;
      if (s == 0 || !sectors[s].back_to_back) begin
        while (media_time_next() < sym_time[media_start[s]] - 1.0) begin
          @(negedge clk_i);
        end
      end
      cur_sector = s;
      saw_falling = (s != 0);
      in_sector = 1'b1;
      sec_ctx_i.desc.tag = 16'(sectors[s].tag);
      sec_ctx_i.desc.mode = sectors[s].mode;
      sec_ctx_i.desc.length = 16'(sectors[s].length);
      sec_ctx_i.fe = sectors[s].cfg;
      sec_has_slot_i = sectors[s].has_slot;
      sec_slot_i = SlotW'(s % NumSlots);
      sec_tag_i = 16'(sectors[s].tag);
      sec_status_i = sectors[s].has_slot ? '0 : status_t'(1 << StNoSlot);
      sec_start_i = 1'b1;
      sec_first_i = (s == 0 || !sectors[s].back_to_back);
      sec_ctx_valid_i = (sectors[s].ctx_delay == 0);
      @(negedge clk_i);
      sec_start_i = 1'b0;
      for (int c = 1;; c++) begin
        if (c == sectors[s].ctx_delay) sec_ctx_valid_i = 1'b1;
        if (retire_valid_i && retire_taken) retire_valid_i = 1'b0;
        if (c == 3 && sectors[s].retire_wait) begin
          retire_tag_i = 16'hF100 + 16'(s);
          retire_status_i = status_t'(1 << StAbandoned);
          retire_valid_i = 1'b1;
        end
        retire_taken = retire_valid_i && retire_ready_o;
        if (c == sectors[s].flush_at || c == sectors[s].reset_at) begin
          // The sector is dropped, and the next one starts in the first clock after
          if (c == sectors[s].flush_at) flush_i = 1'b1;
          if (c == sectors[s].reset_at) rst_ni = 1'b0;
          sec_ctx_valid_i = 1'b0;
          for (int k = 0; k <= s; k++) cut[k] = !closed_seen[k] && paired(k);
          cut[s] = 1'b1;
          repeat (3) @(negedge clk_i);
          flush_i = 1'b0;
          rst_ni = 1'b1;
          out_sector = s + 1;
          break;
        end
        if (c == sectors[s].abort_at) begin
          sec_abort_i = 1'b1;
          @(negedge clk_i);
          sec_abort_i = 1'b0;
          sec_ctx_valid_i = 1'b0;
          repeat (sectors[s].restart_gap) @(negedge clk_i);
          break;
        end
        @(negedge clk_i);
        if (sec_end_o) begin
          sec_ctx_valid_i = 1'b0;
          @(negedge clk_i);
          break;
        end
        if (c > 200000) begin
          $display("ERROR: sector %0d never ended", s);
          errors++;
          $finish;
        end
      end
      in_sector = 1'b0;
      if (sectors[s].retire_after) begin
        retire_tag_i = 16'hF000 + 16'(s);
        retire_status_i = status_t'(1 << StAbandoned);
        retire_valid_i = 1'b1;
        while (!retire_ready_o) @(negedge clk_i);
        @(negedge clk_i);
        retire_valid_i = 1'b0;
      end
    end
  endtask

  // Tests
  task automatic setup_test();
    freq_offset = 0.001;
    pulse_pw50 = 1.3;
    noise_sigma = 2.0;
    crosstalk = 0.15;
    r1_delay = 0.0;
    phase_step_clk = -1;
    phase_step = 0.0;
    asp_clk = -1;
    asp_reader = 0;
    asp_len = 0;
    num_sectors = 0;
    case (test_name)
      "dual": begin
        for (int i = 0; i < 3; i++)
        sectors[num_sectors++] = new_sector(ModeDual, 301 + 2 * i, 16 + i);
      end
      "conv": begin
        for (int i = 0; i < 3; i++)
        sectors[num_sectors++] = new_sector(ModeConv, 256 + 3 * i, 32 + i);
      end
      "srtr": begin
        for (int i = 0; i < 3; i++) sectors[num_sectors++] = new_sector(ModeSrtr, 200 + i, 48 + i);
      end
      "mixed": begin
        sectors[num_sectors++] = new_sector(ModeDual, 120, 1);
        sectors[num_sectors++] = new_sector(ModeSrtr, 97, 2);
        sectors[num_sectors++] = new_sector(ModeConv, 61, 3);
        sectors[num_sectors++] = new_sector(ModeDual, 1, 4);
        sectors[num_sectors++] = new_sector(ModeConv, 4, 5);
        sectors[num_sectors++] = new_sector(ModeSrtr, 8, 6);
      end
      "positions": begin
        for (int i = 0; i < 16; i++) begin
          sectors[num_sectors] = new_sector(ModeDual, 40 + i, 64 + i);
          sectors[num_sectors].preamble = 200 + (i % 5);
          num_sectors++;
        end
      end
      "sync_miss": begin
        sectors[num_sectors] = new_sector(ModeDual, 300, 80);
        sectors[num_sectors].destroy_mark = 1'b1;
        sectors[num_sectors].cfg.sync_tol = 4'd0;
        num_sectors++;
        sectors[num_sectors++] = new_sector(ModeDual, 300, 81);
        sectors[num_sectors++] = new_sector(ModeConv, 200, 82);
      end
      "abort": begin
        sectors[num_sectors] = new_sector(ModeDual, 400, 96);
        sectors[num_sectors].abort_at = 160;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeDual, 300, 97);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 600;
        sectors[num_sectors].abort_at = 30;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeConv, 300, 98);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 600;
        num_sectors++;
      end
      "late_ctx": begin
        sectors[num_sectors] = new_sector(ModeDual, 200, 112);
        sectors[num_sectors].ctx_delay = 25;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeSrtr, 150, 113);
        sectors[num_sectors].ctx_delay = 10;
        num_sectors++;
      end
      "slots": begin
        sectors[num_sectors] = new_sector(ModeDual, 200, 128);
        sectors[num_sectors].has_slot = 1'b0;
        sectors[num_sectors].retire_after = 1'b1;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeDual, 200, 129);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 400;
        num_sectors++;
      end
      "asperity": begin
        sectors[num_sectors++] = new_sector(ModeConv, 1500, 144);
        sectors[num_sectors++] = new_sector(ModeDual, 1500, 145);
        asp_reader = 1;
        asp_clk = 400;
        asp_len = 256;
      end
      "asperity_r0": begin
        sectors[num_sectors++] = new_sector(ModeConv, 1500, 160);
        asp_reader = 0;
        asp_clk = 250;
        asp_len = 256;
      end
      "retire_abort": begin
        sectors[num_sectors] = new_sector(ModeDual, 200, 208);
        sectors[num_sectors].abort_at = 162;
        sectors[num_sectors].abort_late = 1'b1;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeConv, 200, 209);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 100;
        sectors[num_sectors].ctx_delay = 30;
        sectors[num_sectors].retire_wait = 1'b1;
        num_sectors++;
        sectors[num_sectors++] = new_sector(ModeDual, 150, 210);
      end
      "abort_restart": begin
        // The next sector starts in the clock after the abort, and a retire is offered while
        // the aborted sector's closing beat is still on its way
        sectors[num_sectors] = new_sector(ModeDual, 200, 232);
        sectors[num_sectors].abort_at = 162;
        sectors[num_sectors].abort_late = 1'b1;
        sectors[num_sectors].restart_gap = 0;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeDual, 200, 233);
        sectors[num_sectors].ctx_delay = 6;
        sectors[num_sectors].retire_wait = 1'b1;
        sectors[num_sectors].abort_at = 60;
        sectors[num_sectors].restart_gap = 2;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeSrtr, 150, 234);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 100;
        num_sectors++;
      end
      "abort_wait": begin
        // Sectors paired but still held by the abort gap when their own abort comes: on time,
        // paired two clocks late, aborted in the clock the run would start and without a slot.
        // Then one whose context never came, one flushed while it waits and a normal one.
        sectors[num_sectors] = new_sector(ModeDual, 400, 264);
        sectors[num_sectors].abort_at = 160;
        sectors[num_sectors].restart_gap = 1;
        num_sectors++;
        for (int i = 0; i < 4; i++) begin
          sectors[num_sectors] = new_sector(ModeDual, 300, 265 + i);
          sectors[num_sectors].ctx_delay = (i == 1) ? 2 : 0;
          sectors[num_sectors].abort_at = (i == 2) ? 14 : (i == 3) ? 5 : 12;
          sectors[num_sectors].has_slot = (i != 3);
          sectors[num_sectors].retire_after = (i == 3);
          sectors[num_sectors].restart_gap = 1;
          num_sectors++;
        end
        sectors[num_sectors] = new_sector(ModeDual, 300, 269);
        sectors[num_sectors].ctx_delay = 20;
        sectors[num_sectors].abort_at = 6;
        sectors[num_sectors].restart_gap = 1;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeDual, 300, 270);
        sectors[num_sectors].flush_at = 8;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeDual, 300, 271);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 100;
        num_sectors++;
      end
      "abort_burst": begin
        // Reads of one sector each, aborted in sector clock 1 every second clock while the
        // sector before them still sends its last columns
        sectors[num_sectors] = new_sector(ModeConv, 600, 280);
        sectors[num_sectors].abort_at = 200;
        sectors[num_sectors].restart_gap = 0;
        num_sectors++;
        for (int i = 0; i < 16; i++) begin
          sectors[num_sectors] = new_sector(ModeDual, 1, 281 + i);
          sectors[num_sectors].abort_at = 1;
          sectors[num_sectors].restart_gap = 0;
          num_sectors++;
        end
        sectors[num_sectors] = new_sector(ModeDual, 300, 297);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 100;
        num_sectors++;
      end
      "abort_short": begin
        // A run aborted in its second clock, and the next one 16 clocks after the abort, which is
        // before the first opens in the column assembly. It runs in another mode, without a slot,
        // and is aborted before its window.
        sectors[num_sectors] = new_sector(ModeDual, 300, 310);
        sectors[num_sectors].abort_at = 1;
        sectors[num_sectors].restart_gap = 0;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeConv, 200, 311);
        sectors[num_sectors].has_slot = 1'b0;
        sectors[num_sectors].abort_at = 40;
        sectors[num_sectors].restart_gap = 1;
        num_sectors++;
        sectors[num_sectors] = new_sector(ModeSrtr, 150, 312);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 100;
        num_sectors++;
      end
      "no_hold": begin
        // With acq_len 1 the integrator never holds, and one gain set runs throughout
        for (int i = 0; i < 2; i++) begin
          sectors[num_sectors] = new_sector(i ? ModeConv : ModeDual, 300, 224 + i);
          sectors[num_sectors].cfg.acq_len = 16'd1;
          sectors[num_sectors].cfg.trk_kp_shift = 4'd6;
          sectors[num_sectors].cfg.trk_ki_shift = 4'd7;
          num_sectors++;
        end
      end
      "resets": begin
        sectors[num_sectors] = new_sector(ModeDual, 300, 192);
        sectors[num_sectors].flush_at = 150;
        num_sectors++;
        sectors[num_sectors++] = new_sector(ModeDual, 300, 193);
        sectors[num_sectors] = new_sector(ModeConv, 300, 194);
        sectors[num_sectors].reset_at = 140;
        num_sectors++;
        sectors[num_sectors++] = new_sector(ModeConv, 300, 195);
        sectors[num_sectors] = new_sector(ModeSrtr, 100, 196);
        sectors[num_sectors].flush_at = 2;
        num_sectors++;
        sectors[num_sectors++] = new_sector(ModeSrtr, 100, 197);
      end
      "phase_step": begin
        sectors[num_sectors++] = new_sector(ModeDual, 2000, 176);
        phase_step_clk = 300;
        phase_step = 0.35;
      end
      "gate_rise": begin
        // A read that starts at a gate rise after a normal end runs from a fresh integrator
        sectors[num_sectors++] = new_sector(ModeDual, 1500, 179);
        sectors[num_sectors] = new_sector(ModeDual, 1500, 180);
        sectors[num_sectors].back_to_back = 1'b0;
        sectors[num_sectors].gap = 300;
        num_sectors++;
      end
      "integ_clamp": begin
        // A sawtooth input gives a Mueller-Muller error of one sign at any phase, rising ramps a
        // positive one and falling ramps a negative one. With both integral shifts at 0 and the
        // gears 3,200 clocks away, the integrator runs into its upper limit in the first sector
        // and into its lower limit in the second, which starts from zero because the first never
        // reached its first narrow gear. Both are dual-reader, because the conventional detector
        // drops the terms of the sawtooth's weak samples in tracking and barely moves. The
        // baseline loop is off so that it keeps the offset.
        for (int i = 0; i < 2; i++) begin
          sectors[num_sectors] = new_sector(ModeDual, 3500, 240 + i);
          sectors[num_sectors].destroy_mark = 1'b1;
          sectors[num_sectors].cfg.sync_tol = 4'd0;
          sectors[num_sectors].cfg.bl_shift = 4'd0;
          sectors[num_sectors].cfg.acq_len = 16'd400;
          sectors[num_sectors].cfg.nco_step = 24'h6C_CCCD;
          sectors[num_sectors].cfg.acq_ki_shift = 4'd0;
          sectors[num_sectors].cfg.trk_ki_shift = 4'd0;
          num_sectors++;
        end
        sawtooth = 1'b1;
      end
      "miss_fast", "miss_slow": begin
        // Missed marks, one on time and one with a late context, each followed by a sector whose
        // window is narrowed to where its mark lies after a found one. The first sector starts at
        // its preamble, so it is found to give the second the lag of a chained start.
        if (test_name == "miss_slow") freq_offset = -0.001;
        sectors[num_sectors++] = new_sector(ModeDual, 2000, 250);
        for (int i = 1; i < 5; i++) begin
          sectors[num_sectors] = new_sector(ModeDual, (i < 3) ? 6000 : 2500, 250 + i);
          if (i % 2 == 1) begin
            sectors[num_sectors].destroy_mark = 1'b1;
            sectors[num_sectors].cfg.sync_tol = 4'd0;
          end
          if (i == 3) sectors[num_sectors].ctx_delay = 30;
          num_sectors++;
        end
      end
      "slip": begin
        // 0.55 of a column in the second sector, which takes the first one's integrator over.
        // The loop settles a column off, 0.45 of a column the other way.
        sectors[num_sectors++] = new_sector(ModeDual, 2000, 177);
        sectors[num_sectors++] = new_sector(ModeDual, 2000, 178);
        phase_step_clk = 1100;
        phase_step = 0.66;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    for (int s = 0; s < num_sectors; s++) begin
      int lag;
      lag = (s == 0 || !sectors[s].back_to_back || sectors[s-1].flush_at >= 0 ||
             sectors[s-1].reset_at >= 0) ? 0 : 21;
      place_window(s, lag);
      // A destroyed mark must not be matched in the data that follows it
      if (sectors[s].destroy_mark) sectors[s].cfg.sync_win_len = 16'd128;
      if (test_name inside {"miss_fast", "miss_slow"} && s > 0 && !sectors[s].destroy_mark) begin
        sectors[s].cfg.sync_win_start = sectors[s].cfg.sync_win_start + 16'd96;
        sectors[s].cfg.sync_win_len   = 16'd48;
      end
    end
  endtask

  // Checks that do not need the model
  task automatic check_results();
    for (int s = 0; s < num_sectors; s++) begin
      status_t expect_status;
      bit expect_data;
      int expect_cols;
      if (cut[s]) begin
        $display("sector %0d tag %0d cut by a reset after %0d beats", s, sectors[s].tag,
                 beats_seen[s]);
        // Every sector before the flushed one has closed by then
        if (test_name == "abort_wait" && sectors[s].flush_at < 0) begin
          $display("ERROR: sector %0d had not closed at the flush", s);
          errors++;
        end
        continue;
      end
      if (!paired(s)) begin
        if (beats_seen[s] != 0 || empty_seen[s] || sync_seen[s] != 0) begin
          $display("ERROR: sector %0d without context sent a beat or a sync result", s);
          errors++;
        end
        $display("sector %0d tag %0d aborted before its context", s, sectors[s].tag);
        continue;
      end
      if (aborted_idle(s) && sync_seen[s] != 0) begin
        $display("ERROR: sector %0d aborted before its run sent %0d sync results", s, sync_seen[s]);
        errors++;
      end
      expect_status = sectors[s].has_slot ? '0 : status_t'(1 << StNoSlot);
      expect_data   = sectors[s].has_slot && !sectors[s].destroy_mark;
      expect_cols   = sectors[s].length;
      if (sectors[s].destroy_mark) expect_status[StSyncMiss] = 1'b1;
      if (sectors[s].abort_late && end_clk[s] != -1) begin
        $display("ERROR: sector %0d raised sec_end_o after its abort", s);
        errors++;
      end
      if (sectors[s].abort_at >= 0 && !sectors[s].abort_late) begin
        expect_status[StTruncated] = 1'b1;
        if (sectors[s].abort_at < 100) expect_data = 1'b0;
      end
      if (status_seen[s] != expect_status) begin
        $display("ERROR: sector %0d status %02h, expected %02h", s, status_seen[s], expect_status);
        errors++;
      end
      if (expect_data && empty_seen[s]) begin
        $display("ERROR: sector %0d sent no data", s);
        errors++;
      end
      if (!expect_data && !empty_seen[s]) begin
        $display("ERROR: sector %0d should be empty", s);
        errors++;
      end
      if (expect_data && (sectors[s].abort_at < 0 || sectors[s].abort_late) &&
          cols_seen[s] != expect_cols) begin
        $display("ERROR: sector %0d sent %0d columns, expected %0d", s, cols_seen[s], expect_cols);
        errors++;
      end
      if (expect_data && sectors[s].abort_at >= 0 && !sectors[s].abort_late &&
          (cols_seen[s] == 0 || cols_seen[s] >= expect_cols)) begin
        $display("ERROR: sector %0d truncated to %0d columns", s, cols_seen[s]);
        errors++;
      end
      if (sectors[s].has_slot && (sectors[s].abort_at < 0 || sectors[s].abort_at > 100) &&
          (sync_seen[s] != 1 || sync_found_seen[s] == sectors[s].destroy_mark)) begin
        $display("ERROR: sector %0d sync report %0d found %0d", s, sync_seen[s],
                 sync_found_seen[s]);
        errors++;
      end
      // Without the integrator hold the acquisition is rough, and after a slip the columns are
      // one off, so only the model counts there
      if (test_name != "no_hold" && test_name != "slip" && test_name != "integ_clamp" &&
          lane_checked[s] > 0 &&
          sign_errs[s] * 33 > lane_checked[s])
      begin
        $display("ERROR: sector %0d: %0d of %0d slicer signs differ from the written bits", s,
                 sign_errs[s], lane_checked[s]);
        errors++;
      end
      $display(
          "sector %0d tag %0d mode %0d: cols %0d status %02h sign errors %0d/%0d slips %0d erased %0d",
          s, sectors[s].tag, sectors[s].mode, cols_seen[s], status_seen[s], sign_errs[s],
          lane_checked[s], slips_seen[s], erased_seen[s]);
    end
    $display("step clamped in %0d clocks, loops frozen in %0d clocks", clamp_clocks, freeze_clocks);
    $display("at most %0d empty packets queued", queue_peak);
    $display("integrator at its upper limit in %0d clocks, at its lower limit in %0d clocks",
             integ_top_clocks, integ_bottom_clocks);
    if (test_name == "integ_clamp" && (integ_top_clocks == 0 || integ_bottom_clocks == 0)) begin
      $display("ERROR: the integrator did not reach both limits");
      errors++;
    end
    if (test_name == "srtr" && clamp_clocks == 0) begin
      $display("ERROR: the acquisition never reached the step clamp");
      errors++;
    end
    while (out_sector < num_sectors && !paired(out_sector)) out_sector++;
    if (out_sector != num_sectors) begin
      $display("ERROR: %0d of %0d sectors closed", out_sector, num_sectors);
      errors++;
    end
    if (test_name == "positions") begin
      for (int j = 0; j < 4; j++) begin
        $display("sync found at sample position %0d: %0d times", j, sync_lanes[j]);
        if (sync_lanes[j] == 0) begin
          $display("ERROR: sync never found at sample position %0d", j);
          errors++;
        end
      end
    end
    if (test_name == "asperity" && freeze_clocks != 0 && sectors[0].mode == ModeConv) begin
      // Reader 1 is unused in the first sector, where the asperity sits
      if (erased_seen[0] != 0) begin
        $display("ERROR: asperity on the unused reader erased %0d columns", erased_seen[0]);
        errors++;
      end
    end
    if (test_name == "asperity" && freeze_clocks != 0) begin
      $display("ERROR: asperity on the unused reader froze the loops for %0d clocks",
               freeze_clocks);
      errors++;
    end
    if (test_name == "asperity_r0" && (freeze_clocks < 48 || erased_seen[0] < 150)) begin
      $display("ERROR: asperity on reader 0: %0d frozen clocks, %0d erased columns", freeze_clocks,
               erased_seen[0]);
      errors++;
    end
    // Loops relock within 512 columns of an asperity or a phase step
    if (test_name == "asperity_r0" || test_name == "phase_step") begin
      // About 1% of the lanes of the last 250 columns, the rate before the disturbance
      if (late_errs[0] > ((sectors[0].mode == ModeConv) ? 2 : 5)) begin
        $display("ERROR: %0d sign errors in the last 250 columns after the disturbance",
                 late_errs[0]);
        errors++;
      end
    end
    if (test_name == "slip" && (slips_seen[0] != 0 || slips_seen[1] < 1)) begin
      $display("ERROR: loop slips %0d before and %0d in the jumped sector", slips_seen[0],
               slips_seen[1]);
      errors++;
    end
    if ((test_name == "slots" || test_name == "retire_abort" || test_name == "abort_restart" ||
         test_name == "abort_wait") && retire_beats != 1) begin
      $display("ERROR: %0d retire beats", retire_beats);
      errors++;
    end
  endtask

  // Files for the model comparison
  task automatic write_sectors();
    int fd;
    fd = $fopen({dump_dir, "/bits.txt"}, "w");
    for (int s = 0; s < num_sectors; s++) begin
      for (int c = 0; c < sectors[s].length && c < MaxCols; c++) begin
        $fwrite(fd, "%0d%0d ", bits0[s][c], bits1[s][c]);
      end
      $fwrite(fd, "\n");
    end
    $fclose(fd);
    fd = $fopen({dump_dir, "/sectors.txt"}, "w");
    for (int s = 0; s < num_sectors; s++) begin
      fe_cfg_t c;
      c = sectors[s].cfg;
      $fwrite(fd, "sector %0d start %0d ctx %0d abort %0d end %0d mode %0d length %0d slot %0d", s,
              start_clk[s], sectors[s].ctx_delay, sectors[s].abort_at, end_clk[s], sectors[s].mode,
              sectors[s].length, sectors[s].has_slot);
      $fwrite(fd, " slips %0d erased %0d sync %0d found %0d cut %0d first %0d", slips_seen[s],
              erased_seen[s], sync_seen[s], sync_found_seen[s], cut[s],
              s == 0 || !sectors[s].back_to_back);
      $fwrite(fd, " bl_shift %0d gain_shift %0d gain_init %0d asym %0d ta_thresh %0d", c.bl_shift,
              c.gain_shift, c.gain_init, int'(c.asym), c.ta_thresh);
      $fwrite(fd, " ta_shift %0d guard %0d nco_step %0d acq_kp_shift %0d acq_ki_shift %0d",
              c.ta_shift, c.guard, c.nco_step, c.acq_kp_shift, c.acq_ki_shift);
      $fwrite(fd, " trk_kp_shift %0d trk_ki_shift %0d acq_len %0d preamble_len %0d",
              c.trk_kp_shift, c.trk_ki_shift, c.acq_len, c.preamble_len);
      $fwrite(fd, " sync_pattern %0d sync_mask %0d sync_tol %0d sync_win_start %0d",
              c.sync_pattern, c.sync_mask, c.sync_tol, c.sync_win_start);
      $fwrite(fd, " sync_win_len %0d r1_phase %0d slip_thresh %0d slip_len %0d\n", c.sync_win_len,
              c.r1_phase, c.slip_thresh, c.slip_len);
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "dual";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = "";
    rand_media = new(longint'(seed));
    rand_noise = new(longint'(seed) + 64'h5151);
    errors = 0;
    clk_count = 0;
    adc_index = 0;
    phase_now = 0.13;
    out_sector = 0;
    for (int k = 0; k < MaxSectors; k++) abort_clk[k] = -1;
    afe_fd = 0;
    rtl_fd = 0;
    dbg_fd = 0;
    if ($test$plusargs("trace")) dbg_fd = $fopen({dump_dir, "/trace.txt"}, "w");
    setup_test();
    build_media();
    if (dump_dir != "") begin
      afe_fd = $fopen({dump_dir, "/afe.txt"}, "w");
      rtl_fd = $fopen({dump_dir, "/rtl.txt"}, "w");
      // The loop step of every clock, which the model comparison checks where the lanes are empty
      if (test_name == "integ_clamp") step_fd = $fopen({dump_dir, "/steps.txt"}, "w");
    end
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    run_sectors();
    repeat (64) @(posedge clk_i);
    check_results();
    if (dump_dir != "") begin
      $fclose(afe_fd);
      $fclose(rtl_fd);
      if (step_fd != 0) $fclose(step_fd);
      write_sectors();
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
