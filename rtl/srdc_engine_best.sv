// Pipelined best-state search over the path metrics, one tree level per clock.
//
// The row of each step (survivor choices, runner-up choices and metric
// differences) is delayed alongside, so it leaves with the best state after
// that same step.
module srdc_engine_best
  import srdc_pkg::*;
#(
    localparam int unsigned Latency = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic  [      PmW-1:0] pm_i  [NumStates],
    input  logic                  conv_i,
    // Row of the same step; runner-up choices and differences a clock later
    input  logic  [          1:0] dec_i [NumStates],
    input  logic  [          1:0] rdec_i[NumStates],
    input  logic  [      DmW-1:0] dm_i  [NumStates],
    output logic  [   StateW-1:0] best_o,
    output surv_t [NumStates-1:0] row_o
);
  `include "srdc_assert.svh"

  typedef struct packed {
    logic              valid;
    logic [StateW-1:0] state;
    logic [PmW-1:0]    metric;
  } entry_t;

  entry_t leaf[NumStates];
  entry_t level1_q[NumStates/2];
  entry_t level2_q[NumStates/4];
  entry_t level3_q[NumStates/8];
  logic [StateW-1:0] best_q;

  // The right entry wins only when strictly better, so ties go to the lower state
  function automatic entry_t pick(entry_t left, entry_t right);
    logic [PmW-1:0] diff;
    diff = right.metric - left.metric;
    if (!right.valid) begin
      return left;
    end
    if (!left.valid || diff[PmW-1]) begin
      return right;
    end
    return left;
  endfunction

  // Only states with both second-track bits zero are real in conventional mode
  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      automatic logic [StateW-1:0] state = StateW'(s);
      leaf[s].valid  = !(conv_i && (state[3] || state[1]));
      leaf[s].state  = state;
      leaf[s].metric = pm_i[s];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumStates / 2; i++) begin
      level1_q[i] <= pick(leaf[2*i], leaf[2*i+1]);
    end
    for (int i = 0; i < NumStates / 4; i++) begin
      level2_q[i] <= pick(level1_q[2*i], level1_q[2*i+1]);
    end
    for (int i = 0; i < NumStates / 8; i++) begin
      level3_q[i] <= pick(level2_q[2*i], level2_q[2*i+1]);
    end
    best_q <= pick(level3_q[0], level3_q[1]).state;
  end

  assign best_o = best_q;

  // Row alignment
  logic [    1:0] dec_pipe_q [  Latency][NumStates];
  logic [    1:0] rdec_pipe_q[Latency-1][NumStates];
  logic [DmW-1:0] dm_pipe_q  [Latency-1][NumStates];

  always_ff @(posedge clk_i) begin
    dec_pipe_q[0]  <= dec_i;
    rdec_pipe_q[0] <= rdec_i;
    dm_pipe_q[0]   <= dm_i;
    for (int i = 1; i < Latency; i++) begin
      dec_pipe_q[i] <= dec_pipe_q[i-1];
    end
    for (int i = 1; i < Latency - 1; i++) begin
      rdec_pipe_q[i] <= rdec_pipe_q[i-1];
      dm_pipe_q[i]   <= dm_pipe_q[i-1];
    end
  end

  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      row_o[s].dec  = dec_pipe_q[Latency-1][s];
      row_o[s].rdec = rdec_pipe_q[Latency-2][s];
      row_o[s].dm   = dm_pipe_q[Latency-2][s];
    end
  end

`ifndef SYNTHESIS
  // The tree has no reset, so the check follows the conventional flag of each
  // level down a reset chain and starts only with entries taken after reset.
  logic [Latency-1:0] conv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_q <= '0;
    end else begin
      conv_q <= {conv_q[Latency-2:0], conv_i};
    end
  end

  `SRDC_ASSERT(BestStateReal, conv_q[Latency-1] |-> (best_o[3] == 1'b0) && (best_o[1] == 1'b0),
               clk_i, rst_ni)
`endif

endmodule
