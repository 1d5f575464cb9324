// Timing recovery for both readers.
// The sector context is latched when it becomes valid, and every clock of
// ingress samples then carries its sector markers in band, so the NCO, the
// interpolators, the loop, the sync search and the column assembly each see
// one sector at a time in clock order. One NCO places the instants, a cubic
// interpolator per reader and sample position computes them, and the loop,
// the sync search and the assembly take the recovered samples from there.
module srdc_timing
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    // Sequencer
    input  logic                             sec_start_i,
    input  logic                             sec_first_i,
    input  logic                             sec_ctx_valid_i,
    // Only the mode, the length and the front-end fields of the context are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                             sec_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             sec_has_slot_i,
    input  logic         [        SlotW-1:0] sec_slot_i,
    input  logic         [         TagW-1:0] sec_tag_i,
    input  status_t                          sec_status_i,
    input  logic                             sec_abort_i,
    output logic                             sec_end_o,
    input  logic                             retire_valid_i,
    output logic                             retire_ready_o,
    input  logic         [         TagW-1:0] retire_tag_i,
    input  status_t                          retire_status_i,
    // Ingress control and samples
    output logic                             ing_start_o,
    output logic                             ing_run_o,
    output mark_t                            ing_mark_o,
    output fe_cfg_t                          ing_cfg_o,
    output logic                             ing_freeze_o,
    input  clk_samples_t                     z0_i,
    input  logic         [SamplesPerClk-1:0] erase0_i,
    input  clk_samples_t                     z1_i,
    input  logic         [SamplesPerClk-1:0] erase1_i,
    input  mark_t                            mark_i,
    // Results
    output logic                             fe_valid_o,
    output fe_beat_t                         fe_beat_o,
    output logic                             erase_inc_o,
    output logic         [        SlotW-1:0] erase_slot_o,
    output logic         [        NcolW-1:0] erase_cols_o,
    output logic                             slip_o,
    output logic         [        SlotW-1:0] slip_slot_o,
    output logic                             sync_o,
    output logic                             sync_found_o,
    output logic         [        SlotW-1:0] sync_slot_o
);
  `include "srdc_assert.svh"

  localparam int unsigned ExtColW = LenW + 3;
  localparam int unsigned WinEndW = LenW + 1;
  localparam int unsigned ChainGap = 21;
  localparam int unsigned InterpLat = 7;
  localparam int unsigned AsmLag = 3;

  // Run hold after an abort
  // A sector may start in any clock after an abort, but its run waits until the aborted
  // sector's clocks have left the pipeline, as if its context had come late.
  logic [$clog2(AbortGap+1)-1:0] abort_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_gap_q <= '0;
    end else if (flush_i) begin
      abort_gap_q <= '0;
    end else if (sec_abort_i) begin
      abort_gap_q <= $bits(abort_gap_q)'(AbortGap - 1);
    end else if (abort_gap_q != '0) begin
      abort_gap_q <= abort_gap_q - 1'b1;
    end
  end

  // Sector at the ports
  logic active_q, latched_q, paired_q;
  logic [GenW-1:0] gen_q;
  logic run_start, run, abort_mark, paired_now, held_abort;
  fe_cfg_t cfg_q;
  mode_e mode_q, run_mode;
  logic [LenW-1:0] length_q;

  assign run_start = (sec_start_i || (active_q && !latched_q)) && sec_ctx_valid_i && !sec_abort_i &&
                     (abort_gap_q == '0);
  assign run = run_start || (active_q && latched_q && !sec_start_i && !sec_abort_i);
  assign abort_mark = sec_abort_i && active_q && latched_q;
  assign paired_now = sec_ctx_valid_i && (sec_start_i || active_q);

  // A paired sector aborted while the abort gap still holds its run has no clocks in the
  // pipeline, so it goes straight to the assembly's queue of empty packets
  assign held_abort = sec_abort_i && active_q && !latched_q && paired_q;

  // The loop integrator runs on from the previous sector of the read. It starts from zero after
  // a reset, an abort or a sector whose descriptor had LAST, and in every sector started by a
  // rise of the read gate, because the new read may be on another track with another frequency
  // offset. A gate fall in the clock of sec_end is no abort, so only the first flag catches it.
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else if (flush_i || sec_abort_i) begin
      fresh_q <= 1'b1;
    end else if (run_start) begin
      fresh_q <= sec_ctx_i.desc.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      latched_q <= 1'b0;
      paired_q  <= 1'b0;
      gen_q     <= '0;
    end else if (flush_i) begin
      active_q  <= 1'b0;
      latched_q <= 1'b0;
      paired_q  <= 1'b0;
    end else begin
      if (sec_start_i) begin
        active_q  <= 1'b1;
        latched_q <= 1'b0;
        gen_q     <= gen_q + 1'b1;
      end
      if (paired_now) begin
        paired_q <= 1'b1;
      end
      if (run_start) begin
        latched_q <= 1'b1;
      end
      if (sec_abort_i || sec_end_o) begin
        active_q  <= 1'b0;
        latched_q <= 1'b0;
        paired_q  <= 1'b0;
      end
    end
  end

  // Tag and slot of a paired sector, kept for an abort before its run
  logic held_has_slot_q;
  logic [SlotW-1:0] held_slot_q;
  logic [TagW-1:0] held_tag_q;
  status_t held_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_has_slot_q <= 1'b0;
      held_slot_q <= '0;
      held_tag_q <= '0;
      held_status_q <= '0;
    end else if (paired_now) begin
      held_has_slot_q <= sec_has_slot_i;
      held_slot_q <= sec_slot_i;
      held_tag_q <= sec_tag_i;
      held_status_q <= sec_status_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      mode_q <= ModeConv;
      length_q <= '0;
    end else if (run_start) begin
      cfg_q <= sec_ctx_i.fe;
      mode_q <= run_mode;
      length_q <= sec_ctx_i.desc.length;
    end
  end

  assign run_mode = datapath_mode(sec_ctx_i.desc.mode);

  logic dual, srtr;
  assign dual = mode_q == ModeDual;
  assign srtr = mode_q == ModeSrtr;

  assign ing_start_o = run_start;
  assign ing_run_o = run;
  assign ing_mark_o = '{
          sec_start: sec_start_i,
          run_start: run_start,
          run: run,
          aborted: abort_mark,
          fresh: fresh_q || sec_first_i,
          same_step: sec_ctx_i.fe.nco_step == cfg_q.nco_step,
          gen: sec_start_i ? gen_q + 1'b1 : gen_q
      };
  assign ing_cfg_o = cfg_q;

  // Extent of a missed sector, counted on the NCO's own instants
  logic [ExtColW-1:0] ext_cols_q;
  logic [WinEndW-1:0] win_end;
  logic [  WinEndW:0] win_clks;
  logic [SecClkW-1:0] end_clk_q;

  assign win_end  = WinEndW'(cfg_q.sync_win_start) + WinEndW'(cfg_q.sync_win_len);
  assign win_clks = ((WinEndW + 1)'(win_end) + 3) >> 2;

  always_ff @(posedge clk_i) begin
    ext_cols_q <= (ExtColW'(cfg_q.preamble_len) + ExtColW'(SyncLenCols) + ExtColW'(length_q)) <<
                  srtr;
    end_clk_q <= (win_clks == '0) ? '0 : SecClkW'(win_clks - 1'b1);
  end

  // Nominal step
  logic [3:1][PosW-1:0] step_nom_q;
  logic [PosW-1:0] step_clamped;

  assign step_clamped = (cfg_q.nco_step < 24'h40_0000) ? (PosW'(1) << PhaseFrac) :
                        PosW'(cfg_q.nco_step);

  always_ff @(posedge clk_i) begin
    step_nom_q[1] <= step_clamped;
    step_nom_q[2] <= step_clamped << 1;
    step_nom_q[3] <= step_clamped + (step_clamped << 1);
  end

  // Loop freeze from the ingress flags
  logic freeze_d;
  assign freeze_d = mark_i.run && ((|erase0_i) || (dual && (|erase1_i)));
  assign ing_freeze_o = freeze_d;

  // Stage A, the clock's samples with the neighbours the taps need
  clk_samples_t za0_q, za1_q;
  logic [SamplesPerClk-1:0] ea0_q, ea1_q;
  sample_t zl0_q, zl1_q;
  logic el0_q, el1_q;
  mark_t mark_a_q;

  always_ff @(posedge clk_i) begin
    za0_q <= z0_i;
    za1_q <= z1_i;
    ea0_q <= erase0_i;
    ea1_q <= erase1_i;
    zl0_q <= za0_q[SamplesPerClk-1];
    zl1_q <= za1_q[SamplesPerClk-1];
    el0_q <= ea0_q[SamplesPerClk-1];
    el1_q <= ea1_q[SamplesPerClk-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_a_q <= '0;
    end else if (flush_i) begin
      mark_a_q <= '0;
    end else begin
      mark_a_q <= mark_i;
    end
  end

  sample_t [WinLen-1:0] win0_d, win1_d;
  logic [WinLen-1:0] wflag0_d, wflag1_d;

  always_comb begin
    win0_d[0]   = mark_a_q.run_start ? '0 : zl0_q;
    win1_d[0]   = mark_a_q.run_start ? '0 : zl1_q;
    wflag0_d[0] = !mark_a_q.run_start && el0_q;
    wflag1_d[0] = !mark_a_q.run_start && el1_q;
    for (int i = 0; i < SamplesPerClk; i++) begin
      win0_d[1+i] = za0_q[i];
      win1_d[1+i] = za1_q[i];
      wflag0_d[1+i] = ea0_q[i];
      wflag1_d[1+i] = ea1_q[i];
      win0_d[1+SamplesPerClk+i] = z0_i[i];
      win1_d[1+SamplesPerClk+i] = z1_i[i];
      wflag0_d[1+SamplesPerClk+i] = erase0_i[i];
      wflag1_d[1+SamplesPerClk+i] = erase1_i[i];
    end
  end

  // NCO
  logic [4:1][PosW-1:0] step_loop;
  logic [SamplesPerClk-1:0] valid_b;
  logic [SamplesPerClk-1:0][1:0] pos0_b;
  logic [SamplesPerClk-1:0][MuW-1:0] mu0_b;
  logic [SamplesPerClk-1:0][2:0] pos1_b;
  logic [SamplesPerClk-1:0][MuW-1:0] mu1_b;
  logic [SmpIdxW-1:0] kbase_b;
  logic [SecClkW-1:0] sec_clk_b;
  mark_t mark_b;

  srdc_nco u_nco (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .mark_i     (mark_a_q),
      .step_nom_i (step_nom_q),
      .step_loop_i(step_loop),
      .r1_phase_i (cfg_q.r1_phase),
      .valid_o    (valid_b),
      .pos0_o     (pos0_b),
      .mu0_o      (mu0_b),
      .pos1_o     (pos1_b),
      .mu1_o      (mu1_b),
      .kbase_o    (kbase_b),
      .sec_clk_o  (sec_clk_b),
      .mark_o     (mark_b)
  );

  // Stage B, taps, flags and window test per instant
  sample_t [WinLen-1:0] win0_b, win1_b;
  logic [WinLen-1:0] wflag0_b, wflag1_b;

  always_ff @(posedge clk_i) begin
    win0_b   <= win0_d;
    win1_b   <= win1_d;
    wflag0_b <= wflag0_d;
    wflag1_b <= wflag1_d;
  end

  sample_t [SamplesPerClk-1:0][3:0] taps0, taps1;
  logic [SamplesPerClk-1:0] flag0_b, flag1_b, in_win_b, past_win_b;
  logic closed_b;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      logic [SecSmpW-1:0] smp;
      flag0_b[j] = 1'b0;
      flag1_b[j] = 1'b0;
      for (int t = 0; t < 4; t++) begin
        taps0[j][t] = win0_b[32'(pos0_b[j])+t];
        taps1[j][t] = win1_b[32'(pos1_b[j])+t];
        flag0_b[j] |= wflag0_b[32'(pos0_b[j])+t];
        flag1_b[j] |= wflag1_b[32'(pos1_b[j])+t];
      end
      smp = {sec_clk_b, pos0_b[j]};
      in_win_b[j] = (smp >= SecSmpW'(cfg_q.sync_win_start)) && (smp < SecSmpW'(win_end));
      past_win_b[j] = smp >= SecSmpW'(win_end);
    end
  end

  // The window has closed once every instant of a clock lies past it
  assign closed_b = mark_b.run && ((past_win_b | ~valid_b) == '1);

  // End of a missed sector
  // The instants of the first 2 qv + 21 clocks count twice. They stand in for the clocks of the
  // sector before its run, so a missed sector ends about where its data ends on the media.
  logic [ExtColW-1:0] count_left_q, count_left;
  logic [SecClkW:0] doubled_end_q;
  logic [3:0] count_inc;
  logic count_done_q, miss_sent_q;
  logic count_done, miss_end_b;

  always_comb begin
    count_inc = 4'($countones(valid_b));
    if (mark_b.run_start || ({1'b0, sec_clk_b} < doubled_end_q)) begin
      count_inc = count_inc << 1;
    end
    count_left = mark_b.run_start ? ext_cols_q : count_left_q;
    count_done = (count_done_q && !mark_b.run_start) ||
                 ((count_left >> 4) == '0 && count_left[3:0] <= count_inc);
  end

  assign miss_end_b = mark_b.run && count_done && (sec_clk_b >= end_clk_q) &&
                      (mark_b.run_start || !miss_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_left_q  <= '0;
      doubled_end_q <= '0;
      count_done_q  <= 1'b0;
      miss_sent_q   <= 1'b0;
    end else if (flush_i) begin
      count_left_q  <= '0;
      doubled_end_q <= '0;
      count_done_q  <= 1'b0;
      miss_sent_q   <= 1'b0;
    end else if (mark_b.run) begin
      count_left_q <= count_done ? '0 : count_left - ExtColW'(count_inc);
      count_done_q <= count_done;
      miss_sent_q  <= miss_end_b || (miss_sent_q && !mark_b.run_start);
      if (mark_b.run_start) begin
        doubled_end_q <= ({1'b0, sec_clk_b} << 1) + (SecClkW + 1)'(ChainGap);
      end
    end
  end

  // Interpolators
  logic [SamplesPerClk-1:0] valid_y, valid_y1;
  sample_t [SamplesPerClk-1:0] y0_y, y1_y;

  for (genvar j = 0; j < SamplesPerClk; j++) begin : g_interp
    srdc_interp u_interp0 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_b[j]),
        .taps_i (taps0[j]),
        .mu_i   (mu0_b[j]),
        .valid_o(valid_y[j]),
        .y_o    (y0_y[j])
    );

    srdc_interp u_interp1 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_b[j]),
        .taps_i (taps1[j]),
        .mu_i   (mu1_b[j]),
        .valid_o(valid_y1[j]),
        .y_o    (y1_y[j])
    );
  end

  // Side information beside the interpolators
  typedef struct packed {
    logic [SamplesPerClk-1:0] flag0;
    logic [SamplesPerClk-1:0] flag1;
    logic [SamplesPerClk-1:0] in_win;
    logic [SmpIdxW-1:0] kbase;
    mark_t mark;
    logic nom_end;
    logic closed;
  } side_t;

  side_t side_b;
  side_t side_q [InterpLat+AsmLag];

  assign side_b = '{
          flag0: flag0_b & valid_b,
          flag1: flag1_b & valid_b,
          in_win: in_win_b,
          kbase: kbase_b,
          mark: mark_b,
          nom_end: miss_end_b,
          closed: closed_b
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < InterpLat + AsmLag; s++) begin
        side_q[s] <= '0;
      end
    end else if (flush_i) begin
      for (int s = 0; s < InterpLat + AsmLag; s++) begin
        side_q[s] <= '0;
      end
    end else begin
      side_q[0] <= side_b;
      for (int s = 1; s < InterpLat + AsmLag; s++) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // The loop and the sync search read some fields here, the assembly others
  /* verilator lint_off UNUSEDSIGNAL */
  side_t side_y;
  side_t side_w;
  /* verilator lint_on UNUSEDSIGNAL */
  assign side_y = side_q[InterpLat-1];

  // Loop
  logic slip;

  srdc_timing_loop u_loop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_i      (side_y.mark.run),
      .run_start_i(side_y.mark.run_start),
      .fresh_i    (side_y.mark.fresh),
      .same_step_i(side_y.mark.same_step),
      .take_i     (run_start),
      .valid_i    (valid_y),
      .y_i        (y0_y),
      .y1_i       (y1_y),
      .dual_i     (dual),
      .conv_i     (mode_q == ModeConv),
      .erase_i    (side_y.flag0 | (dual ? side_y.flag1 : '0)),
      .cfg_i      (cfg_q),
      .step_o     (step_loop),
      .slip_o     (slip)
  );

  // Sync search
  logic found;
  logic [SmpIdxW-1:0] ks;
  logic [SamplesPerClk-1:0] slice_bits;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      slice_bits[j] = !y0_y[j][SampleW-1];
    end
  end

  srdc_sync_search u_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_start_i(side_y.mark.run_start),
      .valid_i    (valid_y),
      .bit_i      (slice_bits),
      .in_window_i(side_y.in_win),
      .kbase_i    (side_y.kbase),
      .srtr_i     (srtr),
      .pattern_i  (cfg_q.sync_pattern),
      .mask_i     (cfg_q.sync_mask),
      .tol_i      (cfg_q.sync_tol),
      .found_o    (found),
      .ks_o       (ks)
  );

  // Recovered samples to the assembly
  rsample_t [SamplesPerClk-1:0] rs_y;
  rsample_t [AsmLag-1:0][SamplesPerClk-1:0] rs_q;
  logic [AsmLag-1:0][SamplesPerClk-1:0] rs_valid_q;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      rs_y[j] = '{y1: y1_y[j], y0: y0_y[j], f1: side_y.flag1[j], f0: side_y.flag0[j]};
    end
  end

  always_ff @(posedge clk_i) begin
    rs_q[0] <= rs_y;
    for (int s = 1; s < AsmLag; s++) begin
      rs_q[s] <= rs_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q <= '0;
    end else if (flush_i) begin
      rs_valid_q <= '0;
    end else begin
      rs_valid_q[0] <= valid_y;
      for (int s = 1; s < AsmLag; s++) begin
        rs_valid_q[s] <= rs_valid_q[s-1];
      end
    end
  end

  assign side_w = side_q[InterpLat+AsmLag-1];

  // Sector fields for the assembly
  // The assembly opens a sector 19 clocks after its run start here, and the next run can start
  // 17 or 18 clocks after it when the first is aborted in its second or third clock, so the
  // fields of both wait in a queue.
  sector_id_t open_in, open_head;
  logic open_full, open_none;

  assign open_in = '{
          mode: run_mode,
          length: sec_ctx_i.desc.length,
          has_slot: sec_has_slot_i,
          slot: sec_slot_i,
          tag: sec_tag_i,
          status: sec_status_i
      };

  srdc_fifo #(
      .T    (sector_id_t),
      .Depth(OpenQueueDepth)
  ) u_open_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (run_start),
      .data_i (open_in),
      .full_o (open_full),
      .pop_i  (side_w.mark.run_start),
      .data_o (open_head),
      .empty_o(open_none),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  srdc_col_assembly u_asm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .port_run_start_i(run_start),
      .port_busy_i     ((active_q && paired_q) || paired_now),
      .port_live_i     (active_q && !sec_abort_i),
      .port_gen_i      (gen_q),
      .gen_i           (side_w.mark.gen),
      .mode_i          (open_head.mode),
      .length_i        (open_head.length),
      .has_slot_i      (open_head.has_slot),
      .slot_i          (open_head.slot),
      .tag_i           (open_head.tag),
      .status_i        (open_head.status),
      .held_abort_i    (held_abort),
      .held_has_slot_i (held_has_slot_q),
      .held_slot_i     (held_slot_q),
      .held_tag_i      (held_tag_q),
      .held_status_i   (held_status_q),
      .run_start_i     (side_w.mark.run_start),
      .abort_i         (side_w.mark.aborted),
      .nom_end_i       (side_w.nom_end),
      .closed_i        (side_w.closed),
      .valid_i         (rs_valid_q[AsmLag-1]),
      .sample_i        (rs_q[AsmLag-1]),
      .kbase_i         (side_w.kbase),
      .found_i         (found),
      .ks_i            (ks),
      .slip_i          (slip),
      .retire_valid_i  (retire_valid_i),
      .retire_ready_o  (retire_ready_o),
      .retire_tag_i    (retire_tag_i),
      .retire_status_i (retire_status_i),
      .fe_valid_o      (fe_valid_o),
      .fe_beat_o       (fe_beat_o),
      .sec_end_o       (sec_end_o),
      .erase_inc_o     (erase_inc_o),
      .erase_slot_o    (erase_slot_o),
      .erase_cols_o    (erase_cols_o),
      .slip_o          (slip_o),
      .slip_slot_o     (slip_slot_o),
      .sync_o          (sync_o),
      .sync_found_o    (sync_found_o),
      .sync_slot_o     (sync_slot_o)
  );

  `SRDC_ASSERT(RunAfterAbortGap, run_start |-> abort_gap_q == '0, clk_i, rst_ni)
  `SRDC_ASSERT(OpenQueueRoom, run_start |-> !open_full, clk_i, rst_ni)
  `SRDC_ASSERT(OpenHasFields, side_w.mark.run_start |-> !open_none, clk_i, rst_ni)
  `SRDC_ASSERT(StartWhenIdle, sec_start_i |-> !active_q, clk_i, rst_ni)
  `SRDC_ASSERT(PairedWhenActive, paired_q |-> active_q, clk_i, rst_ni)
  `SRDC_ASSERT(RunOnlyWhenPaired, latched_q |-> paired_q, clk_i, rst_ni)
  `SRDC_ASSERT(ReaderOneAligned, valid_y == valid_y1, clk_i, rst_ni)
  `SRDC_ASSERT(InstantsOnRun, |valid_b |-> mark_b.run, clk_i, rst_ni)
  `SRDC_ASSERT(WindowStartsLate, run_start |-> sec_ctx_i.fe.sync_win_start >= 16'(MinWinStart),
               clk_i, rst_ni)

endmodule
