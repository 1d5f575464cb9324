// Noise-predictive add-compare-select of the 16-state joint trellis.
//
// The clock before a step subtracts the lag-two term of the hypothesised
// predecessor from every candidate residual, saturates it and squares it, so the
// step itself only muxes one of four squares by the decision just made, adds two
// of them to the path metric and runs the modulo compare and select. The lag-two
// term is kept per state already multiplied by p2 and picked by the same select.
module srdc_engine_acs
  import srdc_pkg::*;
#(
    localparam int unsigned NumChoices = 4,
    localparam int unsigned TermW = 10,
    localparam int unsigned BaseW = TermW + 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Candidate stage, one clock ahead of the step
    input  logic signed [ BaseW-1:0] base_i      [NumTracks][NumStates][NumChoices][2],
    input  logic signed [ TermW-1:0] m2_i        [NumTracks][NumStates][         2],
    input  logic                     cand_early_i,
    input  logic                     cand_erase_i,
    input  logic                     cand_conv_i,
    // Step
    input  logic                     acs_valid_i,
    input  logic                     acs_step0_i,
    input  logic                     acs_conv_i,
    input  logic                     init_first_i,
    input  logic        [StateW-1:0] init_state_i,
    output logic        [   PmW-1:0] pm_o        [NumStates],
    output logic        [       1:0] dec_o       [NumStates],
    output logic        [       1:0] rdec_o      [NumStates],
    output logic        [   DmW-1:0] dm_o        [NumStates]
);
  `include "srdc_assert.svh"

  localparam int unsigned DiffW = BaseW + 1;
  localparam int unsigned NumPairs = NumChoices * (NumChoices - 1) / 2;
  localparam int unsigned NumSquares = 2 ** ResW;
  localparam logic [PmW-1:0] DmMax = PmW'(2 ** DmW - 1);

  typedef logic signed [TermW-1:0] term_t;
  typedef logic [SqW-1:0] square_t;
  typedef logic [PmW-1:0] metric_t;
  typedef square_t square_table_t[NumSquares];

  function automatic square_table_t build_square_table();
    square_table_t table_value;
    for (int entry = 0; entry < NumSquares; entry++) begin
      automatic int r = (entry < NumSquares / 2) ? entry : entry - NumSquares;
      table_value[entry] = SqW'(r * r);
    end
    return table_value;
  endfunction

  localparam square_table_t SquareTable = build_square_table();

  // The table is read with the low bits of the difference while the high bits
  // decide the saturation, which keeps the carry chain and the table in parallel.
  function automatic square_t saturated_square(logic signed [DiffW-1:0] value);
    localparam logic signed [DiffW-1:0] High = DiffW'(2 ** (ResW - 1) - 1);
    localparam logic signed [DiffW-1:0] Low = -DiffW'(2 ** (ResW - 1));
    if (value > High) begin
      return SquareTable[2**(ResW-1)-1];
    end
    if (value < Low) begin
      return SquareTable[2**(ResW-1)];
    end
    return SquareTable[value[ResW-1:0]];
  endfunction

  // Decision-dependent state
  term_t                    l2_cur_q [NumTracks] [ NumStates];
  term_t                    l2_prev_q[NumTracks] [ NumStates];
  metric_t                  pm_q     [NumStates];
  logic    [           1:0] dec_q    [NumStates];
  logic    [NumChoices-1:0] dec_hot_q[NumStates];

  // Step results for the runner-up, resolved one clock later
  metric_t                  cand_q   [NumStates] [NumChoices];
  logic    [  NumPairs-1:0] better_q [NumStates];
  logic    [           1:0] rdec_q   [NumStates];
  logic    [       DmW-1:0] dm_q     [NumStates];
  logic                     conv_q;

  // Candidate squares, indexed [track][P][choice of P][own new bit]
  square_t                  square_q [NumTracks] [ NumStates] [NumChoices] [2];
  term_t                    m2_q     [NumTracks] [ NumStates] [         2];

  // Candidate stage
  term_t                    l2_sel   [NumTracks] [ NumStates];

  // When the step before this candidate runs in this same clock, the current
  // lag-two registers still hold the value after the step before that. After a
  // gap they have moved on once, so the previous copy is the right one.
  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int q = 0; q < NumStates; q++) begin
        if (cand_early_i) begin
          l2_sel[t][q] = '0;
        end else if (acs_valid_i) begin
          l2_sel[t][q] = l2_cur_q[t][q];
        end else begin
          l2_sel[t][q] = l2_prev_q[t][q];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int p = 0; p < NumStates; p++) begin
        for (int c = 0; c < NumChoices; c++) begin
          automatic logic [StateW-1:0] q = {2'(c), 2'(p / 4)};
          for (int nb = 0; nb < 2; nb++) begin
            automatic logic signed [DiffW-1:0] diff;
            diff = DiffW'(base_i[t][p][c][nb]) - DiffW'(l2_sel[t][q]);
            if (cand_erase_i || (cand_conv_i && t == 1)) begin
              square_q[t][p][c][nb] <= '0;
            end else begin
              square_q[t][p][c][nb] <= saturated_square(diff);
            end
          end
        end
      end
    end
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

  // Add compare select
  square_t                  sq_sel   [NumTracks] [ NumStates] [2];
  metric_t                  pm_old   [NumStates];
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
            sq_sel[t][p][nb] |= dec_hot_q[p][c] ? square_q[t][p][c][nb] : '0;
          end
        end
      end
    end

    for (int p = 0; p < NumStates; p++) begin
      if (!acs_step0_i) begin
        pm_old[p] = pm_q[p];
      end else if (init_first_i && (StateW'(p) != init_state_i)) begin
        pm_old[p] = metric_t'(InitPenalty);
      end else begin
        pm_old[p] = '0;
      end
    end

    for (int s = 0; s < NumStates; s++) begin
      automatic logic [StateW-1:0] state = StateW'(s);

      for (int x = 0; x < NumChoices; x++) begin
        automatic logic [StateW-1:0] p = {2'(x), state[3:2]};
        cand_d[s][x] = pm_old[p] + metric_t'(sq_sel[0][p][state[0]])
                     + metric_t'(sq_sel[1][p][state[1]]);
      end

      // Candidate j is better than candidate i when their modulo difference is
      // negative. We form it from the six operands directly rather than from the
      // two sums, which keeps one carry chain in the loop.
      for (int i = 0; i < NumChoices; i++) begin
        for (int j = i + 1; j < NumChoices; j++) begin
          automatic logic [StateW-1:0] pi = {2'(i), state[3:2]};
          automatic logic [StateW-1:0] pj = {2'(j), state[3:2]};
          automatic metric_t diff;
          diff = pm_old[pj] + metric_t'(sq_sel[0][pj][state[0]])
               + metric_t'(sq_sel[1][pj][state[1]]) - pm_old[pi]
               - metric_t'(sq_sel[0][pi][state[0]]) - metric_t'(sq_sel[1][pi][state[1]]);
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

  // Decisions and metrics feed the candidate select, so they are reset to keep
  // the first step of a segment free of unknowns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStates; s++) begin
        pm_q[s]      <= '0;
        dec_q[s]     <= '0;
        dec_hot_q[s] <= NumChoices'(1);
        for (int t = 0; t < NumTracks; t++) begin
          l2_cur_q[t][s]  <= '0;
          l2_prev_q[t][s] <= '0;
        end
      end
    end else if (acs_valid_i) begin
      pm_q      <= pm_d;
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
      automatic metric_t gap = cand_q[s][runner] - pm_q[s];
      rdec_q[s] <= runner;
      dm_q[s]   <= (gap > DmMax) ? DmW'(DmMax) : DmW'(gap);
    end
  end

  assign pm_o   = pm_q;
  assign dec_o  = dec_q;
  assign rdec_o = rdec_q;
  assign dm_o   = dm_q;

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
      if (counted(s, conv_q) && ((pm_q[s] - pm_q[low]) >= PmW'(2 ** (PmW - 1)))) begin
        low = StateW'(s);
      end
    end
    for (int s = 0; s < NumStates; s++) begin
      automatic metric_t spread = pm_q[s] - pm_q[low];
      if (counted(s, conv_q) && (spread > pm_spread)) begin
        pm_spread = spread;
      end
    end
  end

  `SRDC_ASSERT(ConvNoMaskedWinner, acs_valid_i && acs_conv_i |-> !conv_masked, clk_i, rst_ni)
  `SRDC_ASSERT(ConvNoMaskedRunnerUp, runner_conv_q |-> !runner_masked, clk_i, rst_ni)
  `SRDC_ASSERT(MetricSpreadInRange, pm_spread < PmW'(2 ** (PmW - 1)), clk_i, rst_ni)
  `SRDC_ASSERT(DecisionKnown, acs_valid_i |-> !$isunknown(acs_step0_i) && !$isunknown(acs_conv_i),
               clk_i, rst_ni)
`endif

endmodule
