// Simulation model of the ASAP7 fakeregfile_128x64 1R1W macro
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    for (int i = 0; i < 64; i++) begin
      if (wen_in && wmask_in[i]) begin
        mem[waddr_in][i] <= wdata_in[i];
      end
    end
  end

  // Read data holds while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
