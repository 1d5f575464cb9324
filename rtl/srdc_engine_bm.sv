// Label-only half of the engine branch metrics, for one track.
//
// For each column we form y - ideal for all 32 branch labels of the track,
// multiply those errors by both predictor taps, and subtract the lag-one term of
// the previous column from every (state, choice, new bit) candidate. Nothing
// here waits for a decision, so it is a plain pipeline that never stalls.
module srdc_engine_bm
  import srdc_pkg::*;
#(
    parameter  int unsigned Track      = 0,
    localparam int unsigned NumChoices = 4,
    localparam int unsigned TermW      = 10,
    localparam int unsigned BaseW      = TermW + 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    in_valid_i,
    input  logic signed [   YW-1:0] in_y_i,
    input  logic                    in_erase_i,
    input  target_t                 in_target_i,
    input  logic                    in_step0_i,
    output logic signed [BaseW-1:0] base_o     [NumStates][NumChoices][2],
    output logic signed [TermW-1:0] m2_o       [NumStates][         2]
);
  `include "srdc_assert.svh"

  // With 8-bit samples and 7-bit taps |y - ideal| is at most 448, and a 6-bit
  // predictor tap keeps floor(p * e / 32) within the same bound. Ten bits hold
  // both exactly, which is narrower than the noise width of the package.
  localparam int unsigned ErrW = 10;
  localparam int unsigned ProdW = NpW + ErrW;
  localparam int unsigned Other = 1 - Track;

  if (YW != 8 || TapW != 7 || NpW != 6 || NpFrac != 5 || TermW != ErrW) begin : gen_width_check
    $error("srdc_engine_bm error widths assume 8-bit samples, 7-bit taps and 6-bit predictors");
  end

  if (Track >= NumTracks) begin : gen_track_check
    $error("srdc_engine_bm has one instance per track");
  end

  typedef logic signed [ErrW-1:0] noise_t;
  typedef logic signed [TermW-1:0] term_t;

  // Input register
  logic                    s0_valid_q;
  logic                    s0_step0_q;
  logic                    s0_erase_q;
  logic signed [   YW-1:0] s0_y_q;
  target_t                 s0_target_q;

  // Errors of all labels
  logic                    s1_valid_q;
  logic                    s1_step0_q;
  logic                    s1_erase_q;
  logic signed [  NpW-1:0] s1_p1_q;
  logic signed [  NpW-1:0] s1_p2_q;
  noise_t                  s1_err_q    [NumStates][         2];

  // Predictor products
  logic                    s2_valid_q;
  logic                    s2_step0_q;
  noise_t                  s2_err_q    [NumStates][         2];
  term_t                   s2_m1_q     [NumStates][         2];
  term_t                   s2_m2_q     [NumStates][         2];
  term_t                   m1_prev_q   [NumStates][         2];

  // Lag-one candidates
  logic signed [BaseW-1:0] s3_base_q   [NumStates][NumChoices] [2];
  term_t                   s3_m2_q     [NumStates][         2];

  // Level of a bit times a tap, bit 0 is level -1
  function automatic logic signed [IdealW-1:0] level_tap(logic bit_value,
                                                         logic signed [TapW-1:0] tap);
    return bit_value ? IdealW'(tap) : -IdealW'(tap);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= in_valid_i;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Column and target
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s0_y_q      <= in_y_i;
      s0_erase_q  <= in_erase_i;
      s0_target_q <= in_target_i;
      s0_step0_q  <= in_step0_i;
    end
  end

  // Errors y - ideal per predecessor and own new bit
  always_ff @(posedge clk_i) begin
    s1_step0_q <= s0_step0_q;
    s1_erase_q <= s0_erase_q;
    s1_p1_q    <= s0_target_q.p1;
    s1_p2_q    <= s0_target_q.p2;
    for (int p = 0; p < NumStates; p++) begin
      for (int nb = 0; nb < 2; nb++) begin
        automatic logic [StateW-1:0] pred = StateW'(p);
        automatic logic signed [IdealW-1:0] ideal;
        ideal = level_tap(nb[0], s0_target_q.h0) + level_tap(pred[Track], s0_target_q.h1) +
            level_tap(pred[2+Track], s0_target_q.h2) + level_tap(pred[Other], s0_target_q.g1) +
            level_tap(pred[2+Other], s0_target_q.g2);
        s1_err_q[p][nb] <= ErrW'(s0_y_q) - ErrW'(ideal);
      end
    end
  end

  // Predictor products, zero noise on erased columns
  always_ff @(posedge clk_i) begin
    s2_step0_q <= s1_step0_q;
    for (int p = 0; p < NumStates; p++) begin
      for (int nb = 0; nb < 2; nb++) begin
        automatic noise_t noise = s1_erase_q ? '0 : s1_err_q[p][nb];
        automatic logic signed [ProdW-1:0] prod1 = ProdW'(s1_p1_q) * ProdW'(noise);
        automatic logic signed [ProdW-1:0] prod2 = ProdW'(s1_p2_q) * ProdW'(noise);
        s2_err_q[p][nb] <= s1_err_q[p][nb];
        s2_m1_q[p][nb]  <= TermW'(prod1 >>> NpFrac);
        s2_m2_q[p][nb]  <= TermW'(prod2 >>> NpFrac);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      m1_prev_q <= s2_m1_q;
    end
  end

  // The lag-one noise of P is the error of the branch from choice c into P at the
  // previous column, which is label {c, P[3:2]} with own new bit P[Track].
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumStates; p++) begin
      for (int c = 0; c < NumChoices; c++) begin
        automatic logic [StateW-1:0] pred = StateW'(p);
        automatic logic [StateW-1:0] src = {2'(c), pred[3:2]};
        automatic term_t lag_one = s2_step0_q ? '0 : m1_prev_q[src][pred[Track]];
        for (int nb = 0; nb < 2; nb++) begin
          s3_base_q[p][c][nb] <= BaseW'(s2_err_q[p][nb]) - BaseW'(lag_one);
        end
      end
    end
    s3_m2_q <= s2_m2_q;
  end

  assign base_o = s3_base_q;
  assign m2_o   = s3_m2_q;

  `SRDC_ASSERT_KNOWN(InputKnown, in_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(TargetKnownWhenValid, s0_valid_q |-> !$isunknown(s0_target_q), clk_i, rst_ni)

endmodule
