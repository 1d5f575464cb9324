// Property macros for the formal wrappers
`ifndef SRDC_FORMAL_SVH
`define SRDC_FORMAL_SVH

// Yosys takes one immediate expression per check, so the formal build checks the same expression
// on every clock with an immediate assertion. Verilator gets it as a concurrent assertion.
`ifdef FORMAL
`define FORMAL_START(clk, rst_n) \
  logic formal_start_q = 1'b1; \
  always @(posedge clk) formal_start_q <= 1'b0; \
  always @* if (formal_start_q) assume (!(rst_n));

`define FORMAL_ASSERT(name, prop, clk, rst_n) \
  always @* if ((rst_n) && !formal_start_q) name: assert (prop);

`define FORMAL_ASSUME(name, prop, clk, rst_n) \
  always @* if ((rst_n) && !formal_start_q) name: assume (prop);
`else
`define FORMAL_START(clk, rst_n)

`define FORMAL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define FORMAL_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
