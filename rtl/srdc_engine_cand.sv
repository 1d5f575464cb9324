// Candidate squares of one track for the next ACS step.
//
// Every (predecessor, choice, new bit) residual has the lag-two term of its
// hypothesised predecessor taken off, and is saturated and squared. The step in
// the next clock only has to pick one square of four by the decision it has.
module srdc_engine_cand
  import srdc_pkg::*;
#(
    localparam int unsigned NumChoices = 4,
    localparam int unsigned TermW = 10,
    localparam int unsigned BaseW = TermW + 1
) (
    input  logic                    clk_i,
    input  logic signed [BaseW-1:0] base_i   [NumStates][NumChoices][2],
    input  logic signed [TermW-1:0] l2_cur_i [NumStates],
    input  logic signed [TermW-1:0] l2_prev_i[NumStates],
    // Candidate of the first two steps of a segment
    input  logic                    early_i,
    // Step running in this clock
    input  logic                    step_i,
    input  logic                    zero_i,
    output logic        [  SqW-1:0] square_o [NumStates][NumChoices][2]
);

  localparam int unsigned DiffW = BaseW + 1;
  localparam int unsigned NumSquares = 2 ** ResW;

  typedef logic signed [TermW-1:0] term_t;
  typedef logic [SqW-1:0] square_t;
  typedef square_t square_table_t[NumSquares];

  function automatic square_table_t build_square_table();
    square_table_t table_value;
    for (int entry = 0; entry < NumSquares; entry++) begin
      automatic int r = (entry < NumSquares / 2) ? entry : entry - NumSquares;
      table_value[entry] = SqW'(r * r);
    end
    return table_value;
  endfunction

  localparam square_table_t SquareTable = build_square_table();

  // The table is read with the low bits of the difference while the high bits
  // decide the saturation, which keeps the carry chain and the table in parallel.
  function automatic square_t saturated_square(logic signed [DiffW-1:0] value);
    localparam logic signed [DiffW-1:0] High = DiffW'(2 ** (ResW - 1) - 1);
    localparam logic signed [DiffW-1:0] Low = -DiffW'(2 ** (ResW - 1));
    if (value > High) begin
      return SquareTable[2**(ResW-1)-1];
    end
    if (value < Low) begin
      return SquareTable[2**(ResW-1)];
    end
    return SquareTable[value[ResW-1:0]];
  endfunction

  // When the step before this candidate runs in this same clock, the current
  // lag-two registers still hold the value after the step before that. After a
  // gap they have moved on once, so the previous copy is the right one.
  term_t l2_sel[NumStates];

  always_comb begin
    for (int q = 0; q < NumStates; q++) begin
      if (early_i) begin
        l2_sel[q] = '0;
      end else if (step_i) begin
        l2_sel[q] = l2_cur_i[q];
      end else begin
        l2_sel[q] = l2_prev_i[q];
      end
    end
  end

  // Squares, indexed [P][choice of P][own new bit]
  square_t square_q[NumStates][NumChoices][2];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumStates; p++) begin
      for (int c = 0; c < NumChoices; c++) begin
        automatic logic [StateW-1:0] q = {2'(c), 2'(p / 4)};
        for (int nb = 0; nb < 2; nb++) begin
          automatic logic signed [DiffW-1:0] diff;
          diff = DiffW'(base_i[p][c][nb]) - DiffW'(l2_sel[q]);
          if (zero_i) begin
            square_q[p][c][nb] <= '0;
          end else begin
            square_q[p][c][nb] <= saturated_square(diff);
          end
        end
      end
    end
  end

  assign square_o = square_q;

endmodule
