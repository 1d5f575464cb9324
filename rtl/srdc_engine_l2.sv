// Lag-two terms of every state after the step, picked from the step's products by its survivor.
module srdc_engine_l2
  import srdc_pkg::*;
#(
    localparam int unsigned NumChoices = 4,
    localparam int unsigned TermW = 10
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Products with the lag-two tap, one clock ahead of the step
    input  logic signed [     TermW-1:0] m2_i       [NumTracks][NumStates][2],
    input  logic                         acs_valid_i,
    // Survivor of each state after the last step
    input  logic        [NumChoices-1:0] l2_hot_i   [NumStates],
    output logic signed [     TermW-1:0] l2_cur_o   [NumTracks][NumStates],
    output logic signed [     TermW-1:0] l2_prev_o  [NumTracks][NumStates]
);

  typedef logic signed [TermW-1:0] term_t;

  term_t m2_q     [NumTracks][NumStates] [2];
  term_t m2_step_q[NumTracks][NumStates] [2];
  term_t l2_cur   [NumTracks][NumStates];
  term_t l2_prev_q[NumTracks][NumStates];

  always_ff @(posedge clk_i) begin
    m2_q <= m2_i;
    if (acs_valid_i) begin
      m2_step_q <= m2_q;
    end
  end

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int s = 0; s < NumStates; s++) begin
        automatic logic [StateW-1:0] state = StateW'(s);
        l2_cur[t][s] = '0;
        for (int x = 0; x < NumChoices; x++) begin
          l2_cur[t][s] |= l2_hot_i[s][x] ? m2_step_q[t][{2'(x), state[3:2]}][state[t]] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStates; s++) begin
        for (int t = 0; t < NumTracks; t++) begin
          l2_prev_q[t][s] <= '0;
        end
      end
    end else if (acs_valid_i) begin
      l2_prev_q <= l2_cur;
    end
  end

  assign l2_cur_o  = l2_cur;
  assign l2_prev_o = l2_prev_q;

endmodule
