// Assertion macros shared by every module
`ifndef SRDC_ASSERT_SVH
`define SRDC_ASSERT_SVH

`ifndef SYNTHESIS
`define SRDC_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define SRDC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `SRDC_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define SRDC_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define SRDC_ASSERT(name, prop, clk, rst_n)
`define SRDC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SRDC_COVER(name, prop, clk, rst_n)
`endif

`endif
