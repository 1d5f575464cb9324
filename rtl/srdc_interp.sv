// Cubic Farrow interpolator with least-squares rows, seven stages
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
    output sample_t           y_o,
    output sample_t           y_next_o
);
  `include "srdc_assert.svh"

  localparam int unsigned Stages = 7;
  localparam int unsigned PartW = 17;
  localparam int unsigned AccW = 18;
  localparam int unsigned ProdW = 28;

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[Stages];

  // Farrow rows in 1/64 of a sample, as constant multiplies
  localparam int signed RowOne[4] = '{-43, -8, 61, -19};
  localparam int signed RowTwo[4] = '{66, -115, 62, -5};
  localparam int signed RowThree[4] = '{-23, 59, -60, 24};

  logic signed [PartW-1:0] tap[4];

  for (genvar k = 0; k < 4; k++) begin : g_tap
    assign tap[k] = PartW'(taps_i[k]);
  end

  // Each row is summed in two halves, so one stage holds at most two constant products
  logic signed [PartW-1:0] one_lo_d, one_hi_d, two_lo_d, two_hi_d, three_lo_d, three_hi_d;

  assign one_lo_d   = PartW'(RowOne[0]) * tap[0] + PartW'(RowOne[1]) * tap[1];
  assign one_hi_d   = PartW'(RowOne[2]) * tap[2] + PartW'(RowOne[3]) * tap[3];
  assign two_lo_d   = PartW'(RowTwo[0]) * tap[0] + PartW'(RowTwo[1]) * tap[1];
  assign two_hi_d   = PartW'(RowTwo[2]) * tap[2] + PartW'(RowTwo[3]) * tap[3];
  assign three_lo_d = PartW'(RowThree[0]) * tap[0] + PartW'(RowThree[1]) * tap[1];
  assign three_hi_d = PartW'(RowThree[2]) * tap[2] + PartW'(RowThree[3]) * tap[3];

  logic signed [PartW-1:0] one_lo_q, one_hi_q, two_lo_q, two_hi_q, three_lo_q, three_hi_q;
  logic signed [PartW-1:0] c1_q[2:4];
  logic signed [PartW-1:0] c2_q;
  sample_t b_q[1:6];
  logic signed [MuW:0] mu_q[1:5];

  always_ff @(posedge clk_i) begin
    one_lo_q   <= one_lo_d;
    one_hi_q   <= one_hi_d;
    two_lo_q   <= two_lo_d;
    two_hi_q   <= two_hi_d;
    three_lo_q <= three_lo_d;
    three_hi_q <= three_hi_d;
    c1_q[2]    <= one_lo_q + one_hi_q;
    c2_q       <= two_lo_q + two_hi_q;
    b_q[1]     <= taps_i[1];
    mu_q[1]    <= {1'b0, mu_i};
    for (int s = 3; s <= 4; s++) begin
      c1_q[s] <= c1_q[s-1];
    end
    for (int s = 2; s <= 6; s++) begin
      b_q[s] <= b_q[s-1];
    end
    for (int s = 2; s <= 5; s++) begin
      mu_q[s] <= mu_q[s-1];
    end
  end

  // Horner steps, the cubic row as two products summed in the next stage
  logic signed [ProdW-1:0] prod_lo_q, prod_hi_q, prod2_q, prod3_q;
  logic signed [AccW-1:0] acc2_q, acc1_q;

  always_ff @(posedge clk_i) begin
    prod_lo_q <= ProdW'(three_lo_q) * ProdW'(mu_q[1]);
    prod_hi_q <= ProdW'(three_hi_q) * ProdW'(mu_q[1]);
    acc2_q    <= AccW'((prod_lo_q + prod_hi_q) >>> 8) + AccW'(c2_q);
    prod2_q   <= ProdW'(acc2_q) * ProdW'(mu_q[3]);
    acc1_q    <= AccW'(prod2_q >>> 8) + AccW'(c1_q[4]);
    prod3_q   <= ProdW'(acc1_q) * ProdW'(mu_q[5]);
  end

  // Round and saturate
  // The loop takes the sample before our output register and registers it itself, so its error
  // terms start from its own flops.
  logic signed [ProdW-1:0] out_sum;
  sample_t y_next, y_q;

  assign out_sum = (ProdW'(b_q[6]) <<< 6) + (prod3_q >>> 8) + ProdW'(32);
  assign y_next  = sat_sample(24'(out_sum >>> 6));

  always_ff @(posedge clk_i) begin
    y_q <= y_next;
  end

  assign y_o = y_q;
  assign y_next_o = y_next;

  `SRDC_ASSERT_KNOWN(OutKnown, valid_o ? y_o : '0, clk_i, rst_ni)

endmodule
