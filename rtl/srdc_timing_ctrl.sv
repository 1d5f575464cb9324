// Sector control and sample windows of timing recovery.
// The sector context is latched at the run start, and every clock of ingress samples then carries
// its sector markers in band, so each unit behind the control sees one sector at a time in clock
// order. We also pick each instant's taps from the samples around its clock, count the extent of
// a missed sector and delay the markers and recovered samples to the loop, the sync search and
// the column assembly.
module srdc_timing_ctrl
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    // Sequencer
    input  logic                                       sec_start_i,
    input  logic                                       sec_first_i,
    input  logic                                       sec_ctx_valid_i,
    // Only the mode, the length and the front-end fields of the context are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                                       sec_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       sec_has_slot_i,
    input  logic         [        SlotW-1:0]           sec_slot_i,
    input  logic         [         TagW-1:0]           sec_tag_i,
    input  status_t                                    sec_status_i,
    input  logic                                       sec_abort_i,
    input  logic                                       sec_end_i,
    // Ingress
    output logic                                       run_start_o,
    output logic                                       run_o,
    output mark_t                                      ing_mark_o,
    output fe_cfg_t                                    cfg_o,
    output fe_cfg_t                                    cfg_next_o,
    output logic                                       freeze_o,
    input  clk_samples_t                               z0_i,
    input  logic         [SamplesPerClk-1:0]           erase0_i,
    input  clk_samples_t                               z1_i,
    input  logic         [SamplesPerClk-1:0]           erase1_i,
    input  mark_t                                      mark_i,
    // NCO
    output mark_t                                      nco_mark_o,
    output logic         [              3:1][PosW-1:0] step_nom_o,
    input  logic         [SamplesPerClk-1:0]           nco_valid_i,
    input  logic         [SamplesPerClk-1:0][     1:0] pos0_i,
    input  logic         [SamplesPerClk-1:0][     2:0] pos1_i,
    input  logic         [      SmpIdxW-1:0]           kbase_i,
    input  logic         [      SecClkW-1:0]           sec_clk_i,
    input  mark_t                                      nco_mark_i,
    // Interpolators
    output sample_t      [SamplesPerClk-1:0][     3:0] taps0_o,
    output sample_t      [SamplesPerClk-1:0][     3:0] taps1_o,
    input  logic         [SamplesPerClk-1:0]           y_valid_i,
    input  sample_t      [SamplesPerClk-1:0]           y0_i,
    input  sample_t      [SamplesPerClk-1:0]           y1_i,
    // Loop and sync search
    output logic                                       dual_next_o,
    output logic                                       conv_o,
    output logic                                       srtr_o,
    output logic                                       loop_run_o,
    output logic                                       loop_run_start_o,
    output logic                                       loop_fresh_o,
    output logic                                       loop_same_step_o,
    output logic         [SamplesPerClk-1:0]           loop_erase_o,
    output logic         [SamplesPerClk-1:0]           slice_o,
    output logic         [SamplesPerClk-1:0]           in_window_o,
    output logic         [      SmpIdxW-1:0]           sync_kbase_o,
    // Column assembly
    output logic                                       port_busy_o,
    output logic                                       port_live_o,
    output logic         [         GenW-1:0]           port_gen_o,
    output sector_id_t                                 open_o,
    output logic                                       held_abort_o,
    output logic                                       held_has_slot_o,
    output logic         [        SlotW-1:0]           held_slot_o,
    output logic         [         TagW-1:0]           held_tag_o,
    output status_t                                    held_status_o,
    output logic                                       asm_run_start_o,
    output logic         [         GenW-1:0]           asm_gen_o,
    output logic                                       asm_abort_o,
    output logic                                       asm_nom_end_o,
    output logic                                       asm_closed_o,
    output logic         [SamplesPerClk-1:0]           asm_valid_o,
    output rsample_t     [SamplesPerClk-1:0]           asm_sample_o,
    output logic         [      SmpIdxW-1:0]           asm_kbase_o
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
  mode_e   run_mode;
  logic dual_q, conv_q, srtr_q;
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
      if (sec_abort_i || sec_end_i) begin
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

  assign port_busy_o = (active_q && paired_q) || paired_now;
  assign port_live_o = active_q && !sec_abort_i;
  assign port_gen_o = gen_q;
  assign held_abort_o = held_abort;
  assign held_has_slot_o = held_has_slot_q;
  assign held_slot_o = held_slot_q;
  assign held_tag_o = held_tag_q;
  assign held_status_o = held_status_q;

  // Run configuration
  // The mode is kept as one flag per mode, so the units behind us take it straight from a flop.
  // The loop keeps its own copies of the configuration and the dual-reader flag and loads them
  // with the next values given here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      dual_q <= 1'b0;
      conv_q <= 1'b1;
      srtr_q <= 1'b0;
      length_q <= '0;
    end else if (run_start) begin
      cfg_q <= sec_ctx_i.fe;
      dual_q <= run_mode == ModeDual;
      conv_q <= run_mode == ModeConv;
      srtr_q <= run_mode == ModeSrtr;
      length_q <= sec_ctx_i.desc.length;
    end
  end

  assign run_mode = datapath_mode(sec_ctx_i.desc.mode);

  assign cfg_next_o = run_start ? sec_ctx_i.fe : cfg_q;
  assign dual_next_o = run_start ? run_mode == ModeDual : dual_q;
  assign conv_o = conv_q;
  assign srtr_o = srtr_q;
  assign cfg_o = cfg_q;

  assign run_start_o = run_start;
  assign run_o = run;
  assign ing_mark_o = '{
          sec_start: sec_start_i,
          run_start: run_start,
          run: run,
          aborted: abort_mark,
          fresh: fresh_q || sec_first_i,
          same_step: sec_ctx_i.fe.nco_step == cfg_q.nco_step,
          gen: sec_start_i ? gen_q + 1'b1 : gen_q
      };

  // Extent of a missed sector, counted on the NCO's own instants
  logic [ExtColW-1:0] ext_cols_q;
  logic [WinEndW-1:0] win_end;
  logic [  WinEndW:0] win_clks;
  logic [SecClkW-1:0] end_clk_q;

  assign win_end  = WinEndW'(cfg_q.sync_win_start) + WinEndW'(cfg_q.sync_win_len);
  assign win_clks = ((WinEndW + 1)'(win_end) + 3) >> 2;

  always_ff @(posedge clk_i) begin
    ext_cols_q <= (ExtColW'(cfg_q.preamble_len) + ExtColW'(SyncLenCols) + ExtColW'(length_q)) <<
                  srtr_q;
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

  assign step_nom_o = step_nom_q;

  // Loop freeze from the ingress flags
  assign freeze_o   = mark_i.run && ((|erase0_i) || (dual_q && (|erase1_i)));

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

  assign nco_mark_o = mark_a_q;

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

  // Stage B, taps, flags and window test per instant
  sample_t [WinLen-1:0] win0_b, win1_b;
  logic [WinLen-1:0] wflag0_b, wflag1_b;

  always_ff @(posedge clk_i) begin
    win0_b   <= win0_d;
    win1_b   <= win1_d;
    wflag0_b <= wflag0_d;
    wflag1_b <= wflag1_d;
  end

  logic [SamplesPerClk-1:0] flag0_b, flag1_b, in_win_b, past_win_b;
  logic closed_b;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      logic [SecSmpW-1:0] smp;
      flag0_b[j] = 1'b0;
      flag1_b[j] = 1'b0;
      for (int t = 0; t < 4; t++) begin
        taps0_o[j][t] = win0_b[32'(pos0_i[j])+t];
        taps1_o[j][t] = win1_b[32'(pos1_i[j])+t];
        flag0_b[j] |= wflag0_b[32'(pos0_i[j])+t];
        flag1_b[j] |= wflag1_b[32'(pos1_i[j])+t];
      end
      smp = {sec_clk_i, pos0_i[j]};
      in_win_b[j] = (smp >= SecSmpW'(cfg_q.sync_win_start)) && (smp < SecSmpW'(win_end));
      past_win_b[j] = smp >= SecSmpW'(win_end);
    end
  end

  // The window has closed once every instant of a clock lies past it
  assign closed_b = nco_mark_i.run && ((past_win_b | ~nco_valid_i) == '1);

  // End of a missed sector
  // The instants of the first 2 qv + 21 clocks count twice. They stand in for the clocks of the
  // sector before its run, so a missed sector ends about where its data ends on the media.
  logic [ExtColW-1:0] count_left_q, count_left;
  logic [SecClkW:0] doubled_end_q;
  logic [3:0] count_inc;
  logic count_done_q, miss_sent_q;
  logic count_done, miss_end_b;

  always_comb begin
    count_inc = 4'($countones(nco_valid_i));
    if (nco_mark_i.run_start || ({1'b0, sec_clk_i} < doubled_end_q)) begin
      count_inc = count_inc << 1;
    end
    count_left = nco_mark_i.run_start ? ext_cols_q : count_left_q;
    count_done = (count_done_q && !nco_mark_i.run_start) ||
                 ((count_left >> 4) == '0 && count_left[3:0] <= count_inc);
  end

  assign miss_end_b = nco_mark_i.run && count_done && (sec_clk_i >= end_clk_q) &&
                      (nco_mark_i.run_start || !miss_sent_q);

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
    end else if (nco_mark_i.run) begin
      count_left_q <= count_done ? '0 : count_left - ExtColW'(count_inc);
      count_done_q <= count_done;
      miss_sent_q  <= miss_end_b || (miss_sent_q && !nco_mark_i.run_start);
      if (nco_mark_i.run_start) begin
        doubled_end_q <= ({1'b0, sec_clk_i} << 1) + (SecClkW + 1)'(ChainGap);
      end
    end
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
          flag0: flag0_b & nco_valid_i,
          flag1: flag1_b & nco_valid_i,
          in_win: in_win_b,
          kbase: kbase_i,
          mark: nco_mark_i,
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

  // Loop and sync search
  assign loop_run_o = side_y.mark.run;
  assign loop_run_start_o = side_y.mark.run_start;
  assign loop_fresh_o = side_y.mark.fresh;
  assign loop_same_step_o = side_y.mark.same_step;
  assign loop_erase_o = side_y.flag0 | (dual_q ? side_y.flag1 : '0);
  assign in_window_o = side_y.in_win;
  assign sync_kbase_o = side_y.kbase;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      slice_o[j] = !y0_i[j][SampleW-1];
    end
  end

  // Recovered samples to the assembly
  rsample_t [SamplesPerClk-1:0] rs_y;
  rsample_t [AsmLag-1:0][SamplesPerClk-1:0] rs_q;
  logic [AsmLag-1:0][SamplesPerClk-1:0] rs_valid_q;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      rs_y[j] = '{y1: y1_i[j], y0: y0_i[j], f1: side_y.flag1[j], f0: side_y.flag0[j]};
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
      rs_valid_q[0] <= y_valid_i;
      for (int s = 1; s < AsmLag; s++) begin
        rs_valid_q[s] <= rs_valid_q[s-1];
      end
    end
  end

  assign side_w = side_q[InterpLat+AsmLag-1];

  assign asm_run_start_o = side_w.mark.run_start;
  assign asm_gen_o = side_w.mark.gen;
  assign asm_abort_o = side_w.mark.aborted;
  assign asm_nom_end_o = side_w.nom_end;
  assign asm_closed_o = side_w.closed;
  assign asm_valid_o = rs_valid_q[AsmLag-1];
  assign asm_sample_o = rs_q[AsmLag-1];
  assign asm_kbase_o = side_w.kbase;

  // Sector fields for the assembly
  // The assembly opens a sector 19 clocks after its run start here, and the next run can start
  // 17 or 18 clocks after it when the first is aborted in its second or third clock, so the
  // fields of both wait in a queue.
  sector_id_t open_in;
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
      .data_o (open_o),
      .empty_o(open_none),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `SRDC_ASSERT(RunAfterAbortGap, run_start |-> abort_gap_q == '0, clk_i, rst_ni)
  `SRDC_ASSERT(OpenQueueRoom, run_start |-> !open_full, clk_i, rst_ni)
  `SRDC_ASSERT(OpenHasFields, side_w.mark.run_start |-> !open_none, clk_i, rst_ni)
  `SRDC_ASSERT(StartWhenIdle, sec_start_i |-> !active_q, clk_i, rst_ni)
  `SRDC_ASSERT(PairedWhenActive, paired_q |-> active_q, clk_i, rst_ni)
  `SRDC_ASSERT(RunOnlyWhenPaired, latched_q |-> paired_q, clk_i, rst_ni)
  `SRDC_ASSERT(InstantsOnRun, |nco_valid_i |-> nco_mark_i.run, clk_i, rst_ni)
  `SRDC_ASSERT(OneModeFlag, $onehot({dual_q, conv_q, srtr_q}), clk_i, rst_ni)
  `SRDC_ASSERT(WindowStartsLate, run_start |-> sec_ctx_i.fe.sync_win_start >= 16'(MinWinStart),
               clk_i, rst_ni)

endmodule
