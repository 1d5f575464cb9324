// Traceback unit with the ML tracer and its competitor tracers
module srdc_traceback
  import srdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                  load_i,
    input logic  [   StateW-1:0] load_state_i,
    input logic                  row_valid_i,
    input surv_t [NumStates-1:0] row_i,

    output logic [StateW-1:0] ml_state_o,
    output logic [SovaWindow-1:0] competitor_valid_o,
    output logic [SovaWindow-1:0][StateW-1:0] competitor_state_o,
    output logic [SovaWindow-1:0][DmW-1:0] competitor_delta_o
);
  `include "srdc_assert.svh"

  // Competitor k was started k+1 steps above the step the tracers hold, and the
  // oldest one drops out once it has covered its sixteen columns
  logic [StateW-1:0] ml_state_q;
  logic [SovaWindow-1:0] competitor_valid_q;
  logic [SovaWindow-1:0][StateW-1:0] competitor_state_q;
  logic [SovaWindow-1:0][DmW-1:0] competitor_delta_q;

  surv_t ml_entry;
  logic [StateW-1:0] ml_next;
  logic [StateW-1:0] competitor_new_state;
  logic [SovaWindow-2:0][StateW-1:0] competitor_next;

  // One step back along the survivors
  assign ml_entry = row_i[ml_state_q];
  assign ml_next = {ml_entry.dec, ml_state_q[3:2]};
  assign competitor_new_state = {ml_entry.rdec, ml_state_q[3:2]};

  always_comb begin
    for (int k = 0; k < SovaWindow - 1; k++) begin
      competitor_next[k] = {row_i[competitor_state_q[k]].dec, competitor_state_q[k][3:2]};
    end
  end

  // A load starts a new trace and wins over the last row of the previous one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ml_state_q <= '0;
      competitor_valid_q <= '0;
    end else if (flush_i) begin
      ml_state_q <= '0;
      competitor_valid_q <= '0;
    end else if (load_i) begin
      ml_state_q <= load_state_i;
      competitor_valid_q <= '0;
    end else if (row_valid_i) begin
      ml_state_q <= ml_next;
      competitor_valid_q <= {competitor_valid_q[SovaWindow-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      competitor_state_q <= {competitor_next, competitor_new_state};
      competitor_delta_q <= {competitor_delta_q[SovaWindow-2:0], ml_entry.dm};
    end
  end

  assign ml_state_o = ml_state_q;
  assign competitor_valid_o = competitor_valid_q;
  assign competitor_state_o = competitor_state_q;
  assign competitor_delta_o = competitor_delta_q;

  `SRDC_ASSERT(CompetitorsContiguous, ((competitor_valid_q + 1'b1) & competitor_valid_q) == '0,
               clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(RowValidKnown, row_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(LoadKnown, load_i, clk_i, rst_ni)

endmodule
