// Multiply-accumulate of one output column and track of the equalizer FIR.
//
// The 24 tap products of both lanes are formed in one stage, and three stages of 3-input adds
// reduce them to the column's sum. Each stage loads only when its enable is set. The enables come
// from the valid pipeline in srdc_eq_fir, so every instance moves in step with its neighbours.
module srdc_eq_fir_col
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       prod_en_i,
    input  logic                                       sum1_en_i,
    input  logic                                       sum2_en_i,
    input  logic                                       acc_en_i,
    // Term l * EqTaps + k is tap k of lane l
    input  logic        [TermsPerCol-1:0][SampleW-1:0] sample_i,
    input  logic        [TermsPerCol-1:0][  CoefW-1:0] coef_i,
    output logic signed [       AccW-1:0]              acc_o
);
  `include "srdc_assert.svh"

  localparam int unsigned Sum1W = ProdW + 2;
  localparam int unsigned Sum2W = ProdW + 4;
  localparam int unsigned Sum1N = TermsPerCol / 3;
  localparam int unsigned Sum2N = (Sum1N + 2) / 3;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [Sum1W-1:0] sum1_t;
  typedef logic signed [Sum2W-1:0] sum2_t;
  typedef logic signed [AccW-1:0] acc_t;

  // Tap products
  prod_t [TermsPerCol-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    if (prod_en_i) begin
      for (int m = 0; m < TermsPerCol; m++) begin
        prod_q[m] <= prod_t'($signed(coef_i[m])) * prod_t'($signed(sample_i[m]));
      end
    end
  end

  // First adder level, 24 to 8
  sum1_t [Sum1N-1:0] sum1_q;

  always_ff @(posedge clk_i) begin
    if (sum1_en_i) begin
      for (int g = 0; g < Sum1N; g++) begin
        sum1_q[g] <= Sum1W'(prod_q[3*g]) + Sum1W'(prod_q[3*g+1]) + Sum1W'(prod_q[3*g+2]);
      end
    end
  end

  // Second level, 8 to 3
  sum2_t [Sum2N-1:0] sum2_q;

  always_ff @(posedge clk_i) begin
    if (sum2_en_i) begin
      for (int g = 0; g < Sum2N; g++) begin
        sum2_t partial;
        partial = '0;
        for (int m = 3 * g; m < 3 * g + 3; m++) begin
          if (m < Sum1N) begin
            partial = partial + Sum2W'(sum1_q[m]);
          end
        end
        sum2_q[g] <= partial;
      end
    end
  end

  // Last level, 3 to 1
  acc_t acc_q;

  always_ff @(posedge clk_i) begin
    if (acc_en_i) begin
      acc_q <= AccW'(sum2_q[0]) + AccW'(sum2_q[1]) + AccW'(sum2_q[2]);
    end
  end

  assign acc_o = acc_q;

  `SRDC_ASSERT_KNOWN(EnablesKnown, {prod_en_i, sum1_en_i, sum2_en_i, acc_en_i}, clk_i, rst_ni)
  `SRDC_ASSERT(Sum1FollowsProducts, sum1_en_i |-> $past(prod_en_i), clk_i, rst_ni)
  `SRDC_ASSERT(Sum2FollowsSum1, sum2_en_i |-> $past(sum1_en_i), clk_i, rst_ni)
  `SRDC_ASSERT(AccFollowsSum2, acc_en_i |-> $past(sum2_en_i), clk_i, rst_ni)

endmodule
