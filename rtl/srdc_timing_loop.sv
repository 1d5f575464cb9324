// Mueller-Muller timing loop.
// Each clock's reader 0 samples give one summed Mueller-Muller error from
// their slicer decisions. A second-order loop turns the error into the NCO
// step, with acquisition gains for acq_len clocks from the run start and
// tracking gains after that, and the step is clamped to at least one sample so
// no clock needs a fifth instant. The error of clock m sets the step of clock
// m + 12, and a long run of large errors counts as a loop slip.
module srdc_timing_loop
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  run_i,
    input  logic                                  run_start_i,
    input  logic    [SamplesPerClk-1:0]           valid_i,
    input  sample_t [SamplesPerClk-1:0]           y_i,
    input  logic    [SamplesPerClk-1:0]           erase_i,
    // The loop reads only its own fields of the sector configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [              4:1][PosW-1:0] step_o,
    output logic                                  slip_o
);
  `include "srdc_assert.svh"

  localparam int unsigned TermW = SampleW + 2;
  localparam int unsigned SumW = PosW + 1;
  localparam logic signed [SumW-1:0] StepMin = SumW'(1) <<< PhaseFrac;
  localparam logic signed [SumW-1:0] StepMax = (SumW'(1) <<< PhaseW) - 1;
  localparam logic signed [IntegW-1:0] IntegMax = IntegW'((64'sd1 <<< (IntegW - 1)) - 1);
  localparam logic signed [IntegW-1:0] IntegMin = -IntegMax - 1;

  // Detector terms
  sample_t y_prev_q;
  logic signed [TermW-1:0] term_d[SamplesPerClk];
  logic [SamplesPerClk-1:0] have_prev;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      sample_t y_now, y_before;
      logic signed [TermW-1:0] lead, lag;
      y_now = y_i[j];
      y_before = (j == 0) ? y_prev_q : y_i[j-1];
      have_prev[j] = (j == 0) ? !run_start_i : 1'b1;
      lead = y_before[SampleW-1] ? -TermW'(y_now) : TermW'(y_now);
      lag = y_now[SampleW-1] ? -TermW'(y_before) : TermW'(y_before);
      term_d[j] = (valid_i[j] && have_prev[j]) ? lead - lag : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = SamplesPerClk - 1; j >= 0; j--) begin
      if (valid_i[j] && (j == SamplesPerClk - 1 || !valid_i[j+1])) begin
        y_prev_q <= y_i[j];
      end
    end
  end

  // Clock error, gains and shifted terms
  logic signed [TermW-1:0] term_q[SamplesPerClk];
  logic live_q, first_q, frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      first_q  <= 1'b0;
      frozen_q <= 1'b0;
    end else if (flush_i) begin
      live_q   <= 1'b0;
      first_q  <= 1'b0;
      frozen_q <= 1'b0;
    end else begin
      live_q   <= run_i;
      first_q  <= run_start_i;
      frozen_q <= |(valid_i & erase_i);
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
  end

  logic signed [ErrW-1:0] err_sum, err_use;
  logic [15:0] run_clk_q, run_idx;
  logic acquiring, phase_only;
  logic [3:0] kp_shift, ki_shift;
  logic signed [SumW-1:0] prop_term;
  logic signed [IntegW+1:0] integ_shifted, integ_step;

  assign err_sum = ErrW'(term_q[0]) + ErrW'(term_q[1]) + ErrW'(term_q[2]) + ErrW'(term_q[3]);
  assign err_use = (live_q && !frozen_q) ? err_sum : '0;
  assign run_idx = first_q ? '0 : run_clk_q;
  assign acquiring = run_idx < cfg_i.acq_len;
  assign phase_only = run_idx < (cfg_i.acq_len >> 1);
  assign kp_shift = acquiring ? cfg_i.acq_kp_shift : cfg_i.trk_kp_shift;
  assign ki_shift = acquiring ? cfg_i.acq_ki_shift : cfg_i.trk_ki_shift;
  assign prop_term = (SumW'(err_use) <<< 8) >>> kp_shift;
  assign integ_shifted = ((IntegW + 2)'(err_use) <<< 16) >>> ki_shift;
  assign integ_step = phase_only ? '0 : integ_shifted;

  logic signed [  ErrW-1:0] err_q;
  logic signed [  SumW-1:0] prop_q;
  logic signed [IntegW+1:0] integ_step_q;
  logic first_loop_q, slip_clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_clk_q <= '0;
      first_loop_q <= 1'b0;
      slip_clock_q <= 1'b0;
    end else if (flush_i) begin
      run_clk_q <= '0;
      first_loop_q <= 1'b0;
      slip_clock_q <= 1'b0;
    end else begin
      if (live_q) begin
        run_clk_q <= (&run_idx) ? run_idx : run_idx + 1'b1;
      end
      first_loop_q <= first_q;
      slip_clock_q <= live_q && !frozen_q && !acquiring && (cfg_i.slip_len != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_sum;
    prop_q <= prop_term;
    integ_step_q <= integ_step;
  end

  // Integrator and step, the only single-cycle loop here
  logic signed [IntegW-1:0] integ_q, integ_use;
  logic signed [IntegW+1:0] integ_sum;
  logic signed [SumW-1:0] step_sum, step_sum_q;

  assign integ_use = first_loop_q ? '0 : integ_q;
  assign integ_sum = (IntegW + 2)'(integ_use) + integ_step_q;
  assign step_sum  = SumW'({1'b0, cfg_i.nco_step}) + SumW'(integ_use >>> 8) + prop_q;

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
  logic [7:0] slip_run_q, slip_run;
  logic [ErrW-1:0] err_mag;
  logic slip_big, slip_d;

  assign err_mag  = err_q[ErrW-1] ? ErrW'(-err_q) : ErrW'(err_q);
  assign slip_run = first_loop_q ? '0 : slip_run_q;
  assign slip_big = err_mag > (ErrW'(cfg_i.slip_thresh) << 2);
  assign slip_d   = slip_clock_q && slip_big && (slip_run + 1'b1 == cfg_i.slip_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_run_q <= '0;
      slip_o <= 1'b0;
    end else if (flush_i) begin
      slip_run_q <= '0;
      slip_o <= 1'b0;
    end else begin
      slip_o <= slip_d;
      if (slip_clock_q) begin
        slip_run_q <= (slip_big && !slip_d) ? slip_run + 1'b1 : '0;
      end else begin
        slip_run_q <= slip_run;
      end
    end
  end

  `SRDC_ASSERT(StepInRange, step_o[1] >= (PosW'(1) << PhaseFrac), clk_i, rst_ni)
  `SRDC_ASSERT(FirstIsLive, run_start_i |-> run_i, clk_i, rst_ni)

endmodule
