// One-read one-write RAM wrapper, read data one clock later
module srdc_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  `include "srdc_assert.svh"

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // The register-file macros leave a read of the word being written undefined
  `SRDC_ASSERT(NoReadOfWrittenWord, (we_i && re_i) |-> (waddr_i != raddr_i), clk_i, rst_ni)
  `SRDC_ASSERT(WriteInRange, we_i |-> (32'(waddr_i) < Depth), clk_i, rst_ni)
  `SRDC_ASSERT(ReadInRange, re_i |-> (32'(raddr_i) < Depth), clk_i, rst_ni)

endmodule
