// Noise-predictive add-compare-select of the 16-state joint trellis.
//
// The candidate units square every residual a clock ahead, so the step picks
// one square of four per track by the last decision, adds them to the path
// metric in carry-save form and runs the modulo compare. We keep all four
// candidates of a state and select the metric at the front of the next step,
// so only the decision registers follow the compare. The metrics of a
// segment's first step are loaded a clock early.
module srdc_engine_acs
  import srdc_pkg::*;
#(
    localparam int unsigned NumChoices = 4,
    localparam int unsigned NumPairs   = NumChoices * (NumChoices - 1) / 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Candidate stage, one clock ahead of the step
    input  logic [       SqW-1:0] square_i    [NumTracks][NumStates][NumChoices][2],
    input  logic                  init_load_i,
    input  logic                  init_first_i,
    input  logic [    StateW-1:0] init_state_i,
    // Step
    input  logic                  acs_valid_i,
    input  logic                  acs_conv_i,
    output logic [       PmW-1:0] pm_o        [NumStates],
    output logic [           1:0] dec_o       [NumStates],
    // Survivor of each state for the lag-two select
    output logic [NumChoices-1:0] l2_hot_o    [NumStates],
    // Runner-up of the last step and its metric
    output logic [       PmW-1:0] runner_pm_o [NumStates],
    output logic [           1:0] rdec_o      [NumStates]
);
  `include "srdc_assert.svh"

  typedef logic [SqW-1:0] square_t;
  typedef logic [PmW-1:0] metric_t;
  typedef logic [NumChoices-1:0] choice_t;

  // Loop state
  metric_t                cand_q    [NumStates] [NumChoices];
  choice_t                dec_hot_q [NumStates];
  choice_t                pm_hot_q  [NumStates];
  logic                   pm_pen_q  [NumStates];
  logic                   step_q;

  // Held decisions, one copy per consumer group
  choice_t                sq_hold_q [NumStates];
  choice_t                out_hold_q[NumStates];
  choice_t                l2_hold_q [NumStates];

  // Results of the last step
  logic    [NumPairs-1:0] better_q  [NumStates];
  logic                   conv_q;

  // Decision selects
  //
  // The decision register loads on every clock, so after a clock without a
  // step each group falls back to its held copy. The metric select is the
  // exception. It keeps an enable, so that the start metric reaches the
  // compare through the select alone.
  choice_t                sq_hot    [NumStates];
  choice_t                out_hot   [NumStates];
  choice_t                l2_hot    [NumStates];

  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      sq_hot[s]  = step_q ? dec_hot_q[s] : sq_hold_q[s];
      out_hot[s] = step_q ? dec_hot_q[s] : out_hold_q[s];
      l2_hot[s]  = step_q ? dec_hot_q[s] : l2_hold_q[s];
    end
  end

  // Square select and start metrics
  //
  // A step starts from the candidate its state chose, or at a segment start
  // from zero or InitPenalty.
  square_t sq_sel[NumTracks] [NumStates][2];
  metric_t pm    [NumStates];

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int p = 0; p < NumStates; p++) begin
        for (int nb = 0; nb < 2; nb++) begin
          sq_sel[t][p][nb] = '0;
          for (int c = 0; c < NumChoices; c++) begin
            sq_sel[t][p][nb] |= sq_hot[p][c] ? square_i[t][p][c][nb] : '0;
          end
        end
      end
    end

    for (int p = 0; p < NumStates; p++) begin
      pm[p] = pm_pen_q[p] ? metric_t'(InitPenalty) : '0;
      for (int c = 0; c < NumChoices; c++) begin
        pm[p] |= pm_hot_q[p][c] ? cand_q[p][c] : '0;
      end
    end
  end

  // Pairs (i, j) with i < j, in the order 01 02 03 12 13 23
  function automatic int pair_index(int i, int j);
    return (i == 0) ? j - 1 : i + j;
  endfunction

  // Strict scan over the choices in order, skipping one of them. The result
  // only depends on the six pair bits, so it maps to a small function.
  function automatic logic [1:0] scan(logic [NumPairs-1:0] better, logic conv, logic skip_valid,
                                      logic [1:0] skip);
    logic [1:0] best;
    logic       found;
    best  = '0;
    found = 1'b0;
    for (int x = 0; x < NumChoices; x++) begin
      if ((x < 2 || !conv) && !(skip_valid && 2'(x) == skip)) begin
        if (!found || better[pair_index(int'(best), x)]) begin
          best = 2'(x);
        end
        found = 1'b1;
      end
    end
    return best;
  endfunction

  // Carry of a 3:2 compressor, shifted into place with a free carry in
  function automatic metric_t carry_up(logic [PmW-2:0] a, logic [PmW-2:0] b, logic [PmW-2:0] c,
                                       logic carry_in);
    return {(a & b) | (a & c) | (b & c), carry_in};
  endfunction

  // Add compare
  //
  // Each candidate stays as a sum and carry word. The modulo difference of two
  // candidates, whose sign says which is better, is then two more compressor
  // levels and one carry chain, with the two's complement ones entered as free
  // carry ins.
  metric_t                cand_sum [NumStates] [NumChoices];
  metric_t                cand_cry [NumStates] [NumChoices];
  metric_t                cand_d   [NumStates] [NumChoices];
  logic    [NumPairs-1:0] better_d [NumStates];
  logic    [         1:0] dec_d    [NumStates];
  choice_t                dec_hot_d[NumStates];

  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      automatic logic [StateW-1:0] state = StateW'(s);

      for (int x = 0; x < NumChoices; x++) begin
        automatic logic [StateW-1:0] p = {2'(x), state[3:2]};
        automatic metric_t square0 = metric_t'(sq_sel[0][p][state[0]]);
        automatic metric_t square1 = metric_t'(sq_sel[1][p][state[1]]);
        cand_sum[s][x] = pm[p] ^ square0 ^ square1;
        cand_cry[s][x] = carry_up(pm[p][PmW-2:0], square0[PmW-2:0], square1[PmW-2:0], 1'b0);
        cand_d[s][x]   = cand_sum[s][x] + cand_cry[s][x];
      end

      // Candidate j is better than candidate i when their modulo difference is
      // negative
      for (int i = 0; i < NumChoices; i++) begin
        for (int j = i + 1; j < NumChoices; j++) begin
          automatic metric_t sum1, cry1, sum2, cry2, diff;
          sum1 = cand_sum[s][j] ^ cand_cry[s][j] ^ ~cand_sum[s][i];
          cry1 = carry_up(cand_sum[s][j][PmW-2:0], cand_cry[s][j][PmW-2:0],
                          ~cand_sum[s][i][PmW-2:0], 1'b1);
          sum2 = sum1 ^ cry1 ^ ~cand_cry[s][i];
          cry2 = carry_up(sum1[PmW-2:0], cry1[PmW-2:0], ~cand_cry[s][i][PmW-2:0], 1'b1);
          diff = sum2 + cry2;
          better_d[s][pair_index(i, j)] = diff[PmW-1];
        end
      end

      dec_d[s] = scan(better_d[s], acs_conv_i, 1'b0, 2'd0);
      for (int x = 0; x < NumChoices; x++) begin
        dec_hot_d[s][x] = (dec_d[s] == 2'(x));
      end
    end
  end

  // Step registers
  //
  // A segment's start metrics are loaded while its first step is in the
  // candidate stage, which keeps the start of a segment out of the loop. The
  // candidates and output selects still take the last step of the segment
  // before. The held selects are reset to keep the first step of a segment
  // free of unknowns.
  always_ff @(posedge clk_i) begin
    dec_hot_q <= dec_hot_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
      for (int s = 0; s < NumStates; s++) begin
        sq_hold_q[s]  <= NumChoices'(1);
        pm_pen_q[s]   <= 1'b0;
        out_hold_q[s] <= '0;
      end
    end else begin
      step_q     <= acs_valid_i;
      sq_hold_q  <= sq_hot;
      out_hold_q <= out_hot;
      for (int s = 0; s < NumStates; s++) begin
        if (init_load_i) begin
          pm_pen_q[s] <= init_first_i && (StateW'(s) != init_state_i);
        end else if (acs_valid_i) begin
          pm_pen_q[s] <= 1'b0;
        end
      end
    end
  end

  // The metric select has no reset, because a flop with one sets up too late
  // for the loop. Every segment start clears it a clock before its first step.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStates; s++) begin
      if (init_load_i) begin
        pm_hot_q[s] <= '0;
      end else if (acs_valid_i) begin
        pm_hot_q[s] <= dec_hot_d[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acs_valid_i) begin
      cand_q   <= cand_d;
      better_q <= better_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_q <= 1'b0;
    end else if (acs_valid_i) begin
      conv_q <= acs_conv_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStates; s++) begin
        l2_hold_q[s] <= '0;
      end
    end else begin
      l2_hold_q <= l2_hot;
    end
  end

  // Metrics and decisions after the last step
  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      pm_o[s]  = '0;
      dec_o[s] = '0;
      for (int x = 0; x < NumChoices; x++) begin
        pm_o[s] |= out_hot[s][x] ? cand_q[s][x] : '0;
        dec_o[s] |= out_hot[s][x] ? 2'(x) : '0;
      end
    end
  end

  assign l2_hot_o = l2_hot;

  // Runner-up of the last step and its metric
  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      rdec_o[s]      = scan(better_q[s], conv_q, 1'b1, dec_o[s]);
      runner_pm_o[s] = cand_q[s][rdec_o[s]];
    end
  end

  // Invariants
`ifndef SYNTHESIS
  logic           conv_masked;
  logic           runner_masked;
  logic [PmW-1:0] pm_spread;

  always_comb begin
    conv_masked   = 1'b0;
    runner_masked = 1'b0;
    for (int s = 0; s < NumStates; s++) begin
      conv_masked |= dec_d[s][1];
      runner_masked |= rdec_o[s][1];
    end
  end

  // Spread is measured from the best metric under the modulo compare
  function automatic logic counted(int s, logic conv);
    return !(conv && ((s & 'b1010) != 0));
  endfunction

  always_comb begin
    automatic logic [StateW-1:0] low = '0;
    pm_spread = '0;
    for (int s = 1; s < NumStates; s++) begin
      if (counted(s, conv_q) && ((pm_o[s] - pm_o[low]) >= PmW'(2 ** (PmW - 1)))) begin
        low = StateW'(s);
      end
    end
    for (int s = 0; s < NumStates; s++) begin
      automatic metric_t spread = pm_o[s] - pm_o[low];
      if (counted(s, conv_q) && (spread > pm_spread)) begin
        pm_spread = spread;
      end
    end
  end

  `SRDC_ASSERT(ConvNoMaskedWinner, acs_valid_i && acs_conv_i |-> !conv_masked, clk_i, rst_ni)
  `SRDC_ASSERT(ConvNoMaskedRunnerUp, conv_q |-> !runner_masked, clk_i, rst_ni)
  `SRDC_ASSERT(MetricSpreadInRange, pm_spread < PmW'(2 ** (PmW - 1)), clk_i, rst_ni)
  `SRDC_ASSERT(DecisionKnown, acs_valid_i |-> !$isunknown(init_load_i) && !$isunknown(acs_conv_i),
               clk_i, rst_ni)
`endif

endmodule
