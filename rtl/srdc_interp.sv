// Cubic (Catmull-Rom) Farrow interpolator, seven stages
module srdc_interp
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  sample_t [    3:0] taps_i,
    input  logic    [MuW-1:0] mu_i,
    output logic              valid_o,
    output sample_t           y_o
);
  `include "srdc_assert.svh"

  localparam int unsigned Stages = 7;
  localparam int unsigned FarrowW = 13;
  localparam int unsigned AccW = 17;
  localparam int unsigned ProdW = 26;

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[Stages];

  // Farrow coefficients, twice the Catmull-Rom values
  logic signed [FarrowW-1:0] tap_a, tap_b, tap_c, tap_e;
  logic signed [FarrowW-1:0] c1_d, c2_d, c3_d;

  assign tap_a = FarrowW'(taps_i[0]);
  assign tap_b = FarrowW'(taps_i[1]);
  assign tap_c = FarrowW'(taps_i[2]);
  assign tap_e = FarrowW'(taps_i[3]);
  assign c1_d  = tap_c - tap_a;
  assign c2_d  = (tap_a <<< 1) - (tap_b <<< 2) - tap_b + (tap_c <<< 2) - tap_e;
  assign c3_d  = tap_e - tap_a + (tap_b <<< 1) + tap_b - (tap_c <<< 1) - tap_c;

  logic signed [FarrowW-1:0] c1_q[1:4];
  logic signed [FarrowW-1:0] c2_q[1:2];
  logic signed [FarrowW-1:0] c3_q;
  sample_t b_q[1:6];
  logic signed [MuW:0] mu_q[1:5];

  always_ff @(posedge clk_i) begin
    c1_q[1] <= c1_d;
    c2_q[1] <= c2_d;
    c3_q    <= c3_d;
    b_q[1]  <= taps_i[1];
    mu_q[1] <= {1'b0, mu_i};
    for (int s = 2; s <= 4; s++) begin
      c1_q[s] <= c1_q[s-1];
    end
    c2_q[2] <= c2_q[1];
    for (int s = 2; s <= 6; s++) begin
      b_q[s] <= b_q[s-1];
    end
    for (int s = 2; s <= 5; s++) begin
      mu_q[s] <= mu_q[s-1];
    end
  end

  // Horner steps
  logic signed [ProdW-1:0] prod1_q, prod2_q, prod3_q;
  logic signed [AccW-1:0] acc2_q, acc1_q;

  always_ff @(posedge clk_i) begin
    prod1_q <= ProdW'(c3_q) * ProdW'(mu_q[1]);
    acc2_q  <= AccW'(prod1_q >>> 4) + (AccW'(c2_q[2]) <<< 4);
    prod2_q <= ProdW'(acc2_q) * ProdW'(mu_q[3]);
    acc1_q  <= AccW'(prod2_q >>> 8) + (AccW'(c1_q[4]) <<< 4);
    prod3_q <= ProdW'(acc1_q) * ProdW'(mu_q[5]);
  end

  // Round and saturate
  logic signed [ProdW-1:0] out_sum;
  sample_t y_q;

  assign out_sum = (ProdW'(b_q[6]) <<< 5) + (prod3_q >>> 8) + ProdW'(16);

  always_ff @(posedge clk_i) begin
    y_q <= sat_sample(24'(out_sum >>> 5));
  end

  assign y_o = y_q;

  `SRDC_ASSERT_KNOWN(OutKnown, valid_o ? y_o : '0, clk_i, rst_ni)

endmodule
