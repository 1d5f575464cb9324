// Simulation model of the ASAP7 fakeregfile_32x46 1R1W macro
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);
  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    for (int i = 0; i < 46; i++) begin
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
