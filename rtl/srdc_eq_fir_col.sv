// Multiply-accumulate of one output column and track of the equalizer FIR.
//
// The column's 24 samples and coefficients are registered on the way in, so the multiplies start
// from flops of this unit and never from a port. The products, a level of 3-input adds and the sum
// of the eight group sums follow, one stage each, which keeps the latency that the FIR had with
// three add levels. Each stage after the taps loads when its enable from srdc_eq_fir is set.
module srdc_eq_fir_col
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       prod_en_i,
    input  logic                                       sum1_en_i,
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

  // Taps and coefficients. They load on every clock, which saves a mux per bit. Only the clock
  // after a valid window loads products from them, so the other loads do no harm.
  logic [TermsPerCol-1:0][SampleW-1:0] sample_q;
  logic [TermsPerCol-1:0][  CoefW-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    sample_q <= sample_i;
    coef_q   <= coef_i;
  end

  // Tap products
  prod_t [TermsPerCol-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    if (prod_en_i) begin
      for (int m = 0; m < TermsPerCol; m++) begin
        prod_q[m] <= prod_t'($signed(coef_q[m])) * prod_t'($signed(sample_q[m]));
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

  // Last level, 8 to 3 to 1
  acc_t acc_q;

  always_ff @(posedge clk_i) begin
    if (acc_en_i) begin
      acc_t total;
      total = '0;
      for (int g = 0; g < Sum2N; g++) begin
        sum2_t partial;
        partial = '0;
        for (int m = 3 * g; m < 3 * g + 3; m++) begin
          if (m < Sum1N) begin
            partial = partial + Sum2W'(sum1_q[m]);
          end
        end
        total = total + AccW'(partial);
      end
      acc_q <= total;
    end
  end

  assign acc_o = acc_q;

  `SRDC_ASSERT_KNOWN(EnablesKnown, {prod_en_i, sum1_en_i, acc_en_i}, clk_i, rst_ni)
  `SRDC_ASSERT(Sum1FollowsProducts, sum1_en_i |-> $past(prod_en_i), clk_i, rst_ni)
  `SRDC_ASSERT(AccFollowsSum1, acc_en_i |-> $past(sum1_en_i), clk_i, rst_ni)

endmodule
