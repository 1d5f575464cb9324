// Runner-up choice and saturated metric difference of every state, a clock after the step.
module srdc_engine_runner
  import srdc_pkg::*;
(
    input  logic           clk_i,
    input  logic [PmW-1:0] pm_i       [NumStates],
    input  logic [PmW-1:0] runner_pm_i[NumStates],
    input  logic [    1:0] rdec_i     [NumStates],
    output logic [    1:0] rdec_o     [NumStates],
    output logic [DmW-1:0] dm_o       [NumStates]
);

  localparam logic [PmW-1:0] DmMax = PmW'(2 ** DmW - 1);

  logic [    1:0] rdec_q[NumStates];
  logic [DmW-1:0] dm_q  [NumStates];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStates; s++) begin
      automatic logic [PmW-1:0] gap = runner_pm_i[s] - pm_i[s];
      rdec_q[s] <= rdec_i[s];
      dm_q[s]   <= (gap > DmMax) ? DmW'(DmMax) : DmW'(gap);
    end
  end

  assign rdec_o = rdec_q;
  assign dm_o   = dm_q;

endmodule
