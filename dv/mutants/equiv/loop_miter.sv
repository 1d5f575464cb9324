// Equivalence miter of srdc_timing_loop against a mutated copy of it
module srdc_loop_miter
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        flush_i,
    input logic                        run_i,
    input logic                        run_start_i,
    input logic                        fresh_i,
    input logic                        same_step_i,
    input logic                        take_i,
    input logic    [SamplesPerClk-1:0] valid_i,
    input sample_t [SamplesPerClk-1:0] y_next_i,
    input sample_t [SamplesPerClk-1:0] y1_next_i,
    input logic                        dual_next_i,
    input logic                        conv_i,
    input logic    [SamplesPerClk-1:0] erase_i,
    input fe_cfg_t                     cfg_next_i
);

  typedef struct packed {
    logic [4:1][PosW-1:0] step;
    logic slip;
  } outputs_t;

  outputs_t gold, gate;

  srdc_timing_loop u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_i      (run_i),
      .run_start_i(run_start_i),
      .fresh_i    (fresh_i),
      .same_step_i(same_step_i),
      .take_i     (take_i),
      .valid_i    (valid_i),
      .y_next_i   (y_next_i),
      .y1_next_i  (y1_next_i),
      .dual_next_i(dual_next_i),
      .conv_i     (conv_i),
      .erase_i    (erase_i),
      .cfg_next_i (cfg_next_i),
      .step_o     (gold.step),
      .slip_o     (gold.slip)
  );

  srdc_timing_loop_mutant u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_i      (run_i),
      .run_start_i(run_start_i),
      .fresh_i    (fresh_i),
      .same_step_i(same_step_i),
      .take_i     (take_i),
      .valid_i    (valid_i),
      .y_next_i   (y_next_i),
      .y1_next_i  (y1_next_i),
      .dual_next_i(dual_next_i),
      .conv_i     (conv_i),
      .erase_i    (erase_i),
      .cfg_next_i (cfg_next_i),
      .step_o     (gate.step),
      .slip_o     (gate.slip)
  );

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @* if (init_q) assume (!rst_ni);

  // Registers without a reset start with the same contents in both copies
  always @* begin
    if (init_q) begin
      assume (u_gold.y_q == u_gate.y_q && u_gold.y1_q == u_gate.y1_q);
      assume (u_gold.y_prev_q == u_gate.y_prev_q && u_gold.y1_prev_q == u_gate.y1_prev_q);
      assume (u_gold.all_total_q == u_gate.all_total_q);
      assume (u_gold.strong_total_q == u_gate.strong_total_q);
      assume (u_gold.drop_weak_q == u_gate.drop_weak_q && u_gold.prop_q == u_gate.prop_q);
      assume (u_gold.integ_step_q == u_gate.integ_step_q && u_gold.start_q == u_gate.start_q);
      assume (u_gold.diff_q == u_gate.diff_q && u_gold.trend_q == u_gate.trend_q);
      assume (u_gold.dev_q == u_gate.dev_q && u_gold.excess_q == u_gate.excess_q);
      assume (u_gold.freq_q == u_gate.freq_q);
    end
  end

  // Clocks since the first run start after a reset or a flush, saturating at 3
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else if (flush_i) phase_q <= '0;
    else if (phase_q != '0 || run_start_i) phase_q <= phase_q + (phase_q != 2'd3);
  end

  // The loop's run marks leave srdc_timing_ctrl through registers that a reset or a flush
  // clears, and a run mark without run_start needs a run start before it. So after a reset or a
  // flush, run_i stays low until a clock that carries run_start_i, and run_start_i comes with run_i.
  always @* begin
    assume (!run_start_i || run_i);
`ifndef CONTROL
    assume (!run_i || run_start_i || phase_q != '0 || flush_i);
`endif
  end

  // Registers the mutant may move, each until the phase named. run_clk_q differs up to the clock
  // after the run start, the gain and gear flags up to the run start, slip_acq_q and the average
  // frequency's load flag one clock longer, and excess_q, armed_q and the average frequency until
  // the run's first loop clock has overwritten them.
  logic same_count, same_gains, same_slip_acq, same_excess, same_armed, same_freq, same_rest;

  assign same_count = u_gold.run_clk_q == u_gate.run_clk_q;
  assign same_gains =
      u_gold.acquiring_q == u_gate.acquiring_q && u_gold.phase_only_q == u_gate.phase_only_q &&
      u_gold.gear1_q == u_gate.gear1_q && u_gold.kp_shift_q == u_gate.kp_shift_q &&
      u_gold.ki_shift_q == u_gate.ki_shift_q && u_gold.drop_weak_q == u_gate.drop_weak_q;
  assign same_slip_acq = u_gold.slip_acq_q == u_gate.slip_acq_q;
  assign same_excess = u_gold.excess_q == u_gate.excess_q;
  assign same_armed = u_gold.armed_q == u_gate.armed_q;
  assign same_freq = u_gold.freq_q == u_gate.freq_q;

  // Every other register
  assign same_rest =
      u_gold.live_q == u_gate.live_q && u_gold.dual_q == u_gate.dual_q &&
      u_gold.first_q == u_gate.first_q && u_gold.fresh_q == u_gate.fresh_q &&
      u_gold.frozen_q == u_gate.frozen_q && u_gold.same_step_q == u_gate.same_step_q &&
      u_gold.first_loop_q == u_gate.first_loop_q && u_gold.slip_count_q == u_gate.slip_count_q &&
      u_gold.carried_q == u_gate.carried_q && u_gold.settle_step_q == u_gate.settle_step_q &&
      u_gold.settled_q == u_gate.settled_q && u_gold.carry_q == u_gate.carry_q &&
      u_gold.carry_learned_q == u_gate.carry_learned_q && u_gold.integ0_q == u_gate.integ0_q &&
      u_gold.integ_q == u_gate.integ_q && u_gold.step_sum_q == u_gate.step_sum_q &&
      u_gold.step_o == u_gate.step_o && u_gold.leak_q == u_gate.leak_q &&
      u_gold.slip_o == u_gate.slip_o && u_gold.y_prev_q == u_gate.y_prev_q &&
      u_gold.y1_prev_q == u_gate.y1_prev_q && u_gold.all_total_q == u_gate.all_total_q &&
      u_gold.strong_total_q == u_gate.strong_total_q && u_gold.wide_run_q == u_gate.wide_run_q &&
      u_gold.prop_q == u_gate.prop_q &&
      u_gold.integ_step_q == u_gate.integ_step_q && u_gold.start_q == u_gate.start_q &&
      u_gold.diff_q == u_gate.diff_q && u_gold.trend_q == u_gate.trend_q &&
      u_gold.dev_q == u_gate.dev_q && u_gold.freq_hold_q == u_gate.freq_hold_q &&
      u_gold.cfg_q == u_gate.cfg_q && u_gold.dual_mode_q == u_gate.dual_mode_q &&
      u_gold.y_q == u_gate.y_q && u_gold.y1_q == u_gate.y1_q;

  // No run has been live and the run count is still clear, up to the run start and one clock after
  logic idle;

  assign idle = !u_gold.slip_count_q && !u_gold.first_loop_q && u_gold.run_clk_q == '0;

  // Checked from the first clock on, since under reset both copies show their reset values. The
  // control drops the run assumption and keeps only the output check.
  always @* begin
    if (!init_q) begin
      outputs_equal : assert (gold == gate);
`ifndef CONTROL
      rest_equal : assert (same_rest);
      idle_before_start : assert (phase_q != 2'd0 || (idle && !u_gold.live_q && !u_gold.first_q));
      after_start : assert (phase_q != 2'd1 || (idle && u_gold.live_q && u_gold.first_q));
      first_loop : assert (phase_q != 2'd2 || u_gold.first_loop_q);
      count_equal : assert (same_count || phase_q < 2'd2);
      gains_equal : assert (same_gains || phase_q == 2'd0);
      slip_acq_equal : assert (same_slip_acq || phase_q < 2'd2);
      freq_follow_equal : assert (u_gold.freq_follow_q == u_gate.freq_follow_q || phase_q < 2'd2);
      freq_equal : assert (same_freq || phase_q < 2'd3);
      freq_hold_late : assert (phase_q == 2'd3 || !u_gold.freq_hold_q);
      freq_load_first : assert (phase_q != 2'd2 || u_gold.freq_follow_q);
      excess_equal : assert (same_excess || phase_q < 2'd3);
      armed_equal : assert (same_armed || phase_q < 2'd3);
`endif
    end
  end

endmodule
