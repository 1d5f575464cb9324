// Noise-predictive add-compare-select of the 16-state joint trellis.
//
// The candidate units square every residual a clock ahead, so the step only
// picks one square of four per track by the decision just made, adds them to
// the path metric in carry-save form and runs the modulo compare and select.
// The lag-two term is kept per state already multiplied by p2 and picked by the
// same select. Metrics of a segment's first step are loaded a clock early.
module srdc_engine_acs
  import srdc_pkg::*;
#(
    localparam int unsigned NumChoices = 4,
    localparam int unsigned TermW = 10
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Candidate stage, one clock ahead of the step
    input  logic        [   SqW-1:0] square_i    [NumTracks][NumStates][NumChoices][2],
    input  logic signed [ TermW-1:0] m2_i        [NumTracks][NumStates][         2],
    input  logic                     init_load_i,
    input  logic                     init_first_i,
    input  logic        [StateW-1:0] init_state_i,
    // Step
    input  logic                     acs_valid_i,
    input  logic                     acs_conv_i,
    output logic        [   PmW-1:0] pm_o        [NumStates],
    output logic        [       1:0] dec_o       [NumStates],
    output logic        [       1:0] rdec_o      [NumStates],
    output logic        [   DmW-1:0] dm_o        [NumStates],
    output logic signed [ TermW-1:0] l2_cur_o    [NumTracks][NumStates],
    output logic signed [ TermW-1:0] l2_prev_o   [NumTracks][NumStates]
);
  `include "srdc_assert.svh"

  localparam int unsigned NumPairs = NumChoices * (NumChoices - 1) / 2;
  localparam logic [PmW-1:0] DmMax = PmW'(2 ** DmW - 1);

  typedef logic signed [TermW-1:0] term_t;
  typedef logic [SqW-1:0] square_t;
  typedef logic [PmW-1:0] metric_t;

  // Loop state
  term_t                    l2_cur_q [NumTracks] [ NumStates];
  term_t                    l2_prev_q[NumTracks] [ NumStates];
  metric_t                  pm_q     [NumStates];
  logic    [           1:0] dec_q    [NumStates];
  logic    [NumChoices-1:0] dec_hot_q[NumStates];

  // Metrics after the last step, for the output and the runner-up
  metric_t                  pm_out_q [NumStates];

  // Step results for the runner-up, resolved one clock later
  metric_t                  cand_q   [NumStates] [NumChoices];
  logic    [  NumPairs-1:0] better_q [NumStates];
  logic    [           1:0] rdec_q   [NumStates];
  logic    [       DmW-1:0] dm_q     [NumStates];
  logic                     conv_q;

  term_t                    m2_q     [NumTracks] [ NumStates] [2];

  always_ff @(posedge clk_i) begin
    m2_q <= m2_i;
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

  // Add compare select
  //
  // Each candidate stays as a sum and carry word. The modulo difference of two
  // candidates, whose sign says which is better, is then two more compressor
  // levels and one carry chain, with the two's complement ones entered as free
  // carry ins.
  square_t                  sq_sel   [NumTracks] [ NumStates] [2];
  metric_t                  cand_sum [NumStates] [NumChoices];
  metric_t                  cand_cry [NumStates] [NumChoices];
  metric_t                  cand_d   [NumStates] [NumChoices];
  logic    [  NumPairs-1:0] better_d [NumStates];
  logic    [           1:0] dec_d    [NumStates];
  logic    [NumChoices-1:0] dec_hot_d[NumStates];
  metric_t                  pm_d     [NumStates];
  term_t                    l2_d     [NumTracks] [ NumStates];

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int p = 0; p < NumStates; p++) begin
        for (int nb = 0; nb < 2; nb++) begin
          sq_sel[t][p][nb] = '0;
          for (int c = 0; c < NumChoices; c++) begin
            sq_sel[t][p][nb] |= dec_hot_q[p][c] ? square_i[t][p][c][nb] : '0;
          end
        end
      end
    end

    for (int s = 0; s < NumStates; s++) begin
      automatic logic [StateW-1:0] state = StateW'(s);

      for (int x = 0; x < NumChoices; x++) begin
        automatic logic [StateW-1:0] p = {2'(x), state[3:2]};
        automatic metric_t square0 = metric_t'(sq_sel[0][p][state[0]]);
        automatic metric_t square1 = metric_t'(sq_sel[1][p][state[1]]);
        cand_sum[s][x] = pm_q[p] ^ square0 ^ square1;
        cand_cry[s][x] = carry_up(pm_q[p][PmW-2:0], square0[PmW-2:0], square1[PmW-2:0], 1'b0);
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

      pm_d[s] = '0;
      for (int x = 0; x < NumChoices; x++) begin
        pm_d[s] |= dec_hot_d[s][x] ? cand_d[s][x] : '0;
      end
      for (int t = 0; t < NumTracks; t++) begin
        l2_d[t][s] = m2_q[t][{dec_d[s], state[3:2]}][state[t]];
      end
    end
  end

  // Metrics a segment starts from. They are loaded while its first step is in
  // the candidate stage, which keeps the start of a segment out of the loop.
  // The output copy still gets the last step of the segment before.
  metric_t pm_init [NumStates];
  metric_t pm_hold [NumStates];
  logic    pm_take;

  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      if (init_first_i && (StateW'(s) != init_state_i)) begin
        pm_init[s] = metric_t'(InitPenalty);
      end else begin
        pm_init[s] = '0;
      end
      pm_hold[s] = init_load_i ? pm_init[s] : pm_q[s];
    end
  end

  assign pm_take = acs_valid_i && !init_load_i;

  // Decisions and metrics feed the candidate select, so they are reset to keep
  // the first step of a segment free of unknowns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStates; s++) begin
        pm_q[s] <= '0;
      end
    end else begin
      pm_q <= pm_take ? pm_d : pm_hold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStates; s++) begin
        pm_out_q[s]  <= '0;
        dec_q[s]     <= '0;
        dec_hot_q[s] <= NumChoices'(1);
        for (int t = 0; t < NumTracks; t++) begin
          l2_cur_q[t][s]  <= '0;
          l2_prev_q[t][s] <= '0;
        end
      end
    end else if (acs_valid_i) begin
      pm_out_q  <= pm_d;
      dec_q     <= dec_d;
      dec_hot_q <= dec_hot_d;
      l2_cur_q  <= l2_d;
      l2_prev_q <= l2_cur_q;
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

  // Runner-up and its metric difference
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStates; s++) begin
      automatic logic [1:0] runner = scan(better_q[s], conv_q, 1'b1, dec_q[s]);
      automatic metric_t gap = cand_q[s][runner] - pm_out_q[s];
      rdec_q[s] <= runner;
      dm_q[s]   <= (gap > DmMax) ? DmW'(DmMax) : DmW'(gap);
    end
  end

  assign pm_o      = pm_out_q;
  assign dec_o     = dec_q;
  assign rdec_o    = rdec_q;
  assign dm_o      = dm_q;
  assign l2_cur_o  = l2_cur_q;
  assign l2_prev_o = l2_prev_q;

  // Invariants
`ifndef SYNTHESIS
  logic           conv_masked;
  logic           runner_masked;
  logic           runner_conv_q;
  logic [PmW-1:0] pm_spread;

  always_comb begin
    conv_masked   = 1'b0;
    runner_masked = 1'b0;
    for (int s = 0; s < NumStates; s++) begin
      conv_masked |= dec_d[s][1];
      runner_masked |= rdec_q[s][1];
    end
  end

  // Runner-up choices have no reset, so their conventional flag is a reset flop
  // rather than a past value that reaches back before the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runner_conv_q <= 1'b0;
    end else begin
      runner_conv_q <= conv_q;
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
      if (counted(s, conv_q) && ((pm_out_q[s] - pm_out_q[low]) >= PmW'(2 ** (PmW - 1)))) begin
        low = StateW'(s);
      end
    end
    for (int s = 0; s < NumStates; s++) begin
      automatic metric_t spread = pm_out_q[s] - pm_out_q[low];
      if (counted(s, conv_q) && (spread > pm_spread)) begin
        pm_spread = spread;
      end
    end
  end

  `SRDC_ASSERT(ConvNoMaskedWinner, acs_valid_i && acs_conv_i |-> !conv_masked, clk_i, rst_ni)
  `SRDC_ASSERT(ConvNoMaskedRunnerUp, runner_conv_q |-> !runner_masked, clk_i, rst_ni)
  `SRDC_ASSERT(MetricSpreadInRange, pm_spread < PmW'(2 ** (PmW - 1)), clk_i, rst_ni)
  `SRDC_ASSERT(DecisionKnown, acs_valid_i |-> !$isunknown(init_load_i) && !$isunknown(acs_conv_i),
               clk_i, rst_ni)
`endif

endmodule
