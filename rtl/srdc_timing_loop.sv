// Mueller-Muller timing loop.
// Each clock's recovered samples give one summed Mueller-Muller error, from
// reader 0 alone or, in dual-reader mode, from both readers with decisions
// that take out a share of the other reader's track. A second-order loop turns
// the error into the NCO step, acquisition gains first and tracking gains
// after acq_len clocks (one gear wider at first in a run that starts a read),
// and the step is clamped to at least one sample so no
// clock needs a fifth instant. The error of clock m sets the step of clock
// m + 12. The integrator carries over to the next sector of a read once the
// run has reached its first narrow gear. A clock whose error is frozen by an
// erasure runs the NCO at the loop's average frequency. A loop slip is counted
// when the loop's phase moves too far from the slow trend of its own integrator.
module srdc_timing_loop
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  run_i,
    input  logic                                  run_start_i,
    input  logic                                  fresh_i,
    input  logic                                  same_step_i,
    input  logic                                  take_i,
    input  logic    [SamplesPerClk-1:0]           valid_i,
    input  sample_t [SamplesPerClk-1:0]           y_next_i,
    input  sample_t [SamplesPerClk-1:0]           y1_next_i,
    input  logic                                  dual_next_i,
    input  logic                                  conv_i,
    input  logic    [SamplesPerClk-1:0]           erase_i,
    input  fe_cfg_t                               cfg_next_i,
    output logic    [              4:1][PosW-1:0] step_o,
    output logic                                  slip_o
);
  `include "srdc_assert.svh"

  localparam int unsigned TermW = SampleW + 2;
  localparam int unsigned PropScale = 14;
  localparam int unsigned IntegScale = 16;
  localparam int unsigned RunW = 21;
  localparam int unsigned Gear1Shift = 3;
  localparam int unsigned Gear2Shift = 5;
  localparam int unsigned WideShift = 2;
  localparam int unsigned SumW = PosW + 1;
  localparam logic signed [SumW-1:0] StepMin = SumW'(1) <<< PhaseFrac;
  localparam logic signed [SumW-1:0] StepMax = (SumW'(1) <<< PhaseW) - 1;
  localparam logic signed [IntegW-1:0] IntegMax = IntegW'((64'sd1 <<< (IntegW - 1)) - 1);
  localparam logic signed [IntegW-1:0] IntegMin = -IntegMax - 1;

  // Detector terms
  localparam int unsigned CrossW = SampleW + 3;
  // A third of the slicer level. Behind the AFE filter this gives the conventional detector the
  // most slope per unit of noise, about 1.4 times what half the slicer level gives.
  localparam sample_t WeakLevel = sample_t'(AgcLevel / 3);

  // Own copies of the run configuration, the mode and the recovered samples
  // Each is loaded with the next value of the register it copies, so the two agree in every clock
  // and the error terms and the step start from flops of this unit. Only the loop's own fields of
  // the configuration are read.
  /* verilator lint_off UNUSEDSIGNAL */
  fe_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dual_mode_q;
  sample_t [SamplesPerClk-1:0] y_q, y1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      dual_mode_q <= 1'b0;
    end else begin
      cfg_q <= cfg_next_i;
      dual_mode_q <= dual_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    y_q  <= y_next_i;
    y1_q <= y1_next_i;
  end

  sample_t y_prev_q, y1_prev_q;
  logic signed [TermW-1:0] term_d[SamplesPerClk];
  logic signed [TermW-1:0] term1_d[SamplesPerClk];
  logic [SamplesPerClk-1:0] have_prev;
  logic [SamplesPerClk-1:0] weak_d;

  // In dual-reader mode the decision of one reader is the sign of 4 y - y_other,
  // which removes most of the other detected track from it. Slicing the raw
  // sample instead leaves the detector gain at a third of what true bits give.
  function automatic logic decide(sample_t own, sample_t other, logic use_other);
    logic signed [CrossW-1:0] value;
    value = (CrossW'(own) <<< 2) - (use_other ? CrossW'(other) : '0);
    return value[CrossW-1];
  endfunction

  function automatic logic is_weak(sample_t value);
    return (value > -WeakLevel) && (value < WeakLevel);
  endfunction

  function automatic logic signed [TermW-1:0] mm_term(sample_t latest, sample_t earlier,
                                                      logic latest_neg, logic earlier_neg);
    logic signed [TermW-1:0] lead, lag;
    lead = earlier_neg ? -TermW'(latest) : TermW'(latest);
    lag  = latest_neg ? -TermW'(earlier) : TermW'(earlier);
    return lead - lag;
  endfunction

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      sample_t y_now, y_before, y1_now, y1_before;
      logic live;
      y_now = y_q[j];
      y1_now = y1_q[j];
      y_before = (j == 0) ? y_prev_q : y_q[j-1];
      y1_before = (j == 0) ? y1_prev_q : y1_q[j-1];
      have_prev[j] = (j == 0) ? !run_start_i : 1'b1;
      live = valid_i[j] && have_prev[j];
      weak_d[j] = is_weak(y_now) || is_weak(y_before);
      term_d[j] = live ? mm_term(
        y_now,
        y_before,
        decide(
          y_now, y1_now, dual_mode_q
        ),
        decide(
          y_before, y1_before, dual_mode_q)
      ) : '0;
      term1_d[j] = (live && dual_mode_q) ? mm_term(y1_now, y1_before, decide(y1_now, y_now, 1'b1),
                                                   decide(y1_before, y_before, 1'b1)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = SamplesPerClk - 1; j >= 0; j--) begin
      if (valid_i[j] && (j == SamplesPerClk - 1 || !valid_i[j+1])) begin
        y_prev_q  <= y_q[j];
        y1_prev_q <= y1_q[j];
      end
    end
  end

  // Clock error, gains and shifted terms
  logic live_q, dual_q, first_q, fresh_q, frozen_q, same_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      dual_q <= 1'b0;
      first_q <= 1'b0;
      fresh_q <= 1'b0;
      frozen_q <= 1'b0;
      same_step_q <= 1'b0;
    end else if (flush_i) begin
      live_q <= 1'b0;
      dual_q <= 1'b0;
      first_q <= 1'b0;
      fresh_q <= 1'b0;
      frozen_q <= 1'b0;
      same_step_q <= 1'b0;
    end else begin
      live_q <= run_i;
      dual_q <= dual_mode_q;
      first_q <= run_start_i;
      fresh_q <= run_start_i && fresh_i;
      frozen_q <= |(valid_i & erase_i);
      same_step_q <= same_step_i;
    end
  end

  logic signed [ErrW-1:0] err_sum, err_use;
  logic [RunW-1:0] run_clk_q, run_idx, run_inc, idx_next;
  logic acq_next, hold_next, gear1_next, gear2_next, wide_run, wide_next;
  logic wide_run_q;
  logic acquiring_q, phase_only_q, gear1_q;
  logic [3:0] kp_next, ki_next, kp_shift_q, ki_shift_q, trk_kp, trk_ki;
  logic signed [SumW-1:0] prop_term;
  logic signed [IntegW+1:0] integ_shifted, integ_step;

  logic signed [ErrW:0] all_total_d, all_total_q, strong_total_d, strong_total_q, term_total;
  logic drop_weak_q;

  // The terms are summed ahead of their register, once with every term and once without the
  // weak ones, and the gate only picks one of the two sums. That leaves the error clock a
  // select and the gain shifts, and keeps the run counter out of the sums.
  always_comb begin
    all_total_d = '0;
    strong_total_d = '0;
    for (int j = 0; j < SamplesPerClk; j++) begin
      all_total_d += (ErrW + 1)'(term_d[j]) + (ErrW + 1)'(term1_d[j]);
      strong_total_d += (weak_d[j] ? '0 : (ErrW + 1)'(term_d[j])) + (ErrW + 1)'(term1_d[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    all_total_q <= all_total_d;
    strong_total_q <= strong_total_d;
  end

  // Both readers' terms are halved together, so the error keeps the scale of one reader
  assign term_total = drop_weak_q ? strong_total_q : all_total_q;
  assign err_sum = dual_q ? ErrW'(term_total >>> 1) : ErrW'(term_total);
  assign err_use = (live_q && !frozen_q) ? err_sum : '0;
  assign run_idx = first_q ? '0 : run_clk_q;
  assign run_inc = (&run_idx) ? run_idx : run_idx + 1'b1;

  // Gains of the next clock
  // The run phase and the shift amounts are set one clock ahead, so the error clock only sees
  // registers. They use cfg_q one clock early. cfg_q changes only with a run start at the input,
  // well ahead of that run's first error, and the loop's work on the previous run's last errors
  // in between is dropped at the run start.
  assign idx_next = (flush_i || run_start_i) ? '0 : live_q ? run_inc : run_clk_q;
  assign acq_next = idx_next < RunW'(cfg_q.acq_len);
  assign hold_next = idx_next < (wide_run ? RunW'(cfg_q.acq_len) : RunW'(cfg_q.acq_len >> 1));

  // Tracking gears, narrower at 8 and 32 times the acquisition length
  assign gear1_next = idx_next >= (RunW'(cfg_q.acq_len) << Gear1Shift);
  assign gear2_next = idx_next >= (RunW'(cfg_q.acq_len) << Gear2Shift);

  // A run that starts a read holds its integrator through all of acquisition, because a start
  // near half a bit can take the whole preamble to pull in. It then tracks one gear wider up to 4
  // times the acquisition length, so its integrator learns the offset before the phase drifts off.
  assign wide_run = run_start_i ? fresh_i : wide_run_q;
  assign wide_next = wide_run && (idx_next < (RunW'(cfg_q.acq_len) << WideShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_run_q <= 1'b1;
    end else if (flush_i) begin
      wide_run_q <= 1'b1;
    end else begin
      wide_run_q <= wide_run;
    end
  end

  always_comb begin
    logic [4:0] kp_sum, ki_sum;
    kp_sum = 5'(cfg_q.trk_kp_shift) + 5'(gear1_next) + 5'(gear2_next);
    ki_sum = 5'(cfg_q.trk_ki_shift) + (5'(gear1_next) << 1) + (5'(gear2_next) << 1);
    trk_kp = kp_sum[4] ? 4'd15 : kp_sum[3:0];
    trk_ki = ki_sum[4] ? 4'd15 : ki_sum[3:0];

    // The wide gear ends before the first narrow one, so it starts from the programmed shifts
    if (wide_next) begin
      trk_kp = (cfg_q.trk_kp_shift == '0) ? '0 : cfg_q.trk_kp_shift - 4'd1;
      trk_ki = (cfg_q.trk_ki_shift < 4'd2) ? '0 : cfg_q.trk_ki_shift - 4'd2;
    end
  end

  // The conventional detector, on one reader, has about half the slope of the dual-reader one, so
  // it acquires with twice the proportional gain
  logic [3:0] acq_kp;

  assign acq_kp  = (conv_i && cfg_q.acq_kp_shift != '0) ? cfg_q.acq_kp_shift - 4'd1 :
                   cfg_q.acq_kp_shift;
  assign kp_next = acq_next ? acq_kp : trk_kp;
  assign ki_next = acq_next ? cfg_q.acq_ki_shift : trk_ki;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquiring_q <= 1'b0;
      phase_only_q <= 1'b0;
      gear1_q <= 1'b0;
      kp_shift_q <= '0;
      ki_shift_q <= '0;
    end else begin
      acquiring_q <= acq_next;
      phase_only_q <= hold_next;
      gear1_q <= gear1_next;
      kp_shift_q <= kp_next;
      ki_shift_q <= ki_next;
    end
  end

  // In conventional mode the terms of samples near zero carry most of the detector noise,
  // because their slicer decisions are often wrong. Once acquisition is over we drop every
  // term with a sample below a third of the slicer level. The preamble is acquired without
  // this gate, because near the wrong phase it would drop the terms that pull the loop in.
  always_ff @(posedge clk_i) begin
    drop_weak_q <= conv_i && !acq_next;
  end

  assign prop_term = (SumW'(err_use) <<< PropScale) >>> kp_shift_q;
  assign integ_shifted = ((IntegW + 2)'(err_use) <<< IntegScale) >>> ki_shift_q;
  assign integ_step = phase_only_q ? '0 : integ_shifted;

  logic signed [  SumW-1:0] prop_q;
  logic signed [IntegW+1:0] integ_step_q;
  logic first_loop_q, slip_count_q, slip_acq_q, carried_q, carried, carry_learned_q;
  logic freq_follow_q, freq_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_clk_q <= '0;
      first_loop_q <= 1'b0;
      slip_count_q <= 1'b0;
      slip_acq_q <= 1'b0;
      carried_q <= 1'b0;
    end else if (flush_i) begin
      run_clk_q <= '0;
      first_loop_q <= 1'b0;
      slip_count_q <= 1'b0;
      slip_acq_q <= 1'b0;
      carried_q <= 1'b0;
    end else begin
      if (live_q) begin
        run_clk_q <= run_inc;
      end
      first_loop_q <= first_q;
      slip_count_q <= live_q && carried && !acquiring_q && (cfg_q.slip_len != '0);
      slip_acq_q <= acquiring_q;
      carried_q <= carried;
    end
  end

  // Slips are counted only in a run that took a learned integrator over at the same nco_step. A
  // run that learns a 0.1% offset from zero moves its phase against the trend by more than a
  // sample, and one that starts after a change of nco_step by about a fifth of a sample.
  assign carried = first_q ? !fresh_q && same_step_q && carry_learned_q : carried_q;

  always_ff @(posedge clk_i) begin
    prop_q <= prop_term;
    integ_step_q <= integ_step;
  end

  // The average frequency follows the integrator through acquisition and holds in a frozen clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_follow_q <= 1'b1;
      freq_hold_q   <= 1'b0;
    end else if (flush_i) begin
      freq_follow_q <= 1'b1;
      freq_hold_q   <= 1'b0;
    end else begin
      freq_follow_q <= acquiring_q || first_q;
      freq_hold_q   <= live_q && frozen_q && !acquiring_q && !first_q;
    end
  end

  // Integrator and step. A run takes over the integrator as it was when the run started at the
  // input, before the last errors of the previous run, which are still in flight then, are
  // integrated with the new sector's mode and gains.
  logic signed [IntegW-1:0] integ_q, integ_use, carry_q, start_q, integ0_q;
  logic settle_step_q, settled_q;
  logic signed [IntegW+1:0] integ_sum;
  logic signed [SumW-1:0] step_sum, step_sum_q, step_excess;

  // Average frequency in the integrator's units. It averages the integrator plus the proportional
  // term, so it lies within their sum's range, and its step part fits the step sum.
  localparam int unsigned FreqW = SumW + 8;
  localparam int unsigned FreqShift = 8;
  logic signed [FreqW-1:0] freq_q, freq_next;
  logic signed [FreqW:0] freq_diff;

  assign integ_use = first_loop_q ? start_q : integ_q;
  assign integ_sum = (IntegW + 2)'(integ_use) + integ_step_q;
  assign step_excess = freq_hold_q ? SumW'(freq_q >>> 8) : SumW'(integ_use >>> 8) + prop_q;
  assign step_sum = SumW'({1'b0, cfg_q.nco_step}) + step_excess;

  assign freq_diff = (FreqW + 1)'(integ_use) + ((FreqW + 1)'(prop_q) <<< 8) - (FreqW + 1)'(freq_q);
  assign freq_next = freq_follow_q ? FreqW'(integ_use) :
                     freq_hold_q ? freq_q : freq_q + FreqW'(freq_diff >>> FreqShift);

  always_ff @(posedge clk_i) begin
    freq_q <= freq_next;
  end

  // A run passes its own integrator on only once it has reached the first narrow gear. A shorter
  // run has not settled its frequency estimate yet and passes on the integrator it started from.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_step_q <= 1'b0;
      settled_q <= 1'b0;
      carry_q <= '0;
      carry_learned_q <= 1'b0;
      integ0_q <= '0;
    end else if (flush_i) begin
      settle_step_q <= 1'b0;
      settled_q <= 1'b0;
      carry_q <= '0;
      carry_learned_q <= 1'b0;
      integ0_q <= '0;
    end else begin
      if (live_q) begin
        settle_step_q <= gear1_q;
      end
      settled_q <= settle_step_q;
      if (take_i) begin
        carry_q <= settled_q ? integ_q : integ0_q;
        carry_learned_q <= settled_q || carried_q;
      end
      if (first_loop_q) begin
        integ0_q <= start_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    start_q <= fresh_q ? '0 : carry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      step_sum_q <= StepMin;
    end else if (flush_i) begin
      integ_q <= '0;
      step_sum_q <= StepMin;
    end else begin
      if (integ_sum > (IntegW + 2)'(IntegMax)) begin
        integ_q <= IntegMax;
      end else if (integ_sum < (IntegW + 2)'(IntegMin)) begin
        integ_q <= IntegMin;
      end else begin
        integ_q <= integ_sum[IntegW-1:0];
      end
      step_sum_q <= step_sum;
    end
  end

  // Clamp and multiples of the step
  logic [PosW-1:0] step1;

  assign step1 = (step_sum_q < StepMin) ? PosW'(StepMin) :
                 (step_sum_q > StepMax) ? PosW'(StepMax) : PosW'(step_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_o[1] <= PosW'(1) << PhaseFrac;
      step_o[2] <= PosW'(2) << PhaseFrac;
      step_o[3] <= PosW'(3) << PhaseFrac;
      step_o[4] <= PosW'(4) << PhaseFrac;
    end else begin
      step_o[1] <= step1;
      step_o[2] <= step1 << 1;
      step_o[3] <= step1 + (step1 << 1);
      step_o[4] <= step1 << 2;
    end
  end

  // Loop slips
  localparam int unsigned DiffW = IntegW + 1;
  localparam int unsigned DevW = SumW + 1;
  localparam int unsigned SlipW = 48;
  localparam int unsigned TrendShift = 10;
  localparam int unsigned SlipUnit = 13;
  localparam logic [7:0] LeakMax = 8'd15;

  logic signed [IntegW-1:0] trend_q, trend_use;
  logic signed [DiffW-1:0] diff_q, diff_use;
  logic signed [DevW-1:0] dev_q, dev_use;
  logic signed [SlipW-1:0] excess_q, excess_use, excess_next, thresh;
  logic [3:0] leak_q;
  logic armed_q, armed_use, over, under, slip_d;

  // A run starts from a zero excess and a trend equal to the integrator it starts with
  assign trend_use = first_loop_q ? start_q : trend_q;
  assign diff_use = first_loop_q ? '0 : diff_q;
  assign dev_use = first_loop_q ? '0 : dev_q;
  assign excess_use = first_loop_q ? '0 : excess_q;
  assign armed_use = first_loop_q || armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q <= '0;
    end else begin
      leak_q <= (cfg_q.slip_len > LeakMax) ? LeakMax[3:0] : cfg_q.slip_len[3:0];
    end
  end
  assign thresh = SlipW'(cfg_q.slip_thresh) <<< SlipUnit;

  // Two compares in parallel keep the magnitude out of the path
  assign over   = (excess_use > thresh) || (excess_use < -thresh);
  assign under  = (excess_use <= (thresh >>> 1)) && (excess_use >= -(thresh >>> 1));
  assign slip_d = slip_count_q && armed_use && over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
      slip_o  <= 1'b0;
    end else if (flush_i) begin
      armed_q <= 1'b1;
      slip_o  <= 1'b0;
    end else begin
      slip_o <= slip_d;
      if (slip_d) begin
        armed_q <= 1'b0;
      end else if (under) begin
        armed_q <= 1'b1;
      end else begin
        armed_q <= armed_use;
      end
    end
  end

  // The shift stays in a signed expression of its own. Next to the unsigned '0 of the hold it
  // would turn into a logical shift.
  assign excess_next = excess_use + SlipW'(dev_use) - (excess_use >>> leak_q);

  // The integrator difference, the trend and the excess each take their own stage
  always_ff @(posedge clk_i) begin
    diff_q <= DiffW'(integ_use) - DiffW'(trend_use);
    trend_q <= trend_use + IntegW'(diff_use >>> TrendShift);
    dev_q <= DevW'(prop_q) + DevW'(diff_use >>> 8);
    excess_q <= slip_acq_q ? '0 : excess_next;
  end

  `SRDC_ASSERT(StepInRange, step_o[1] >= (PosW'(1) << PhaseFrac), clk_i, rst_ni)
  `SRDC_ASSERT(FirstIsLive, run_start_i |-> run_i, clk_i, rst_ni)
  `SRDC_ASSERT(SlipOnCarriedRun, slip_d |-> carried_q, clk_i, rst_ni)
  `SRDC_ASSERT(WideBeforeGears, wide_next |-> !gear1_next, clk_i, rst_ni)

endmodule
