// Order, loss and level checks of srdc_fifo with one tracked word
module srdc_fifo_formal #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned DataW  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             push_i,
    input logic [DataW-1:0] data_i,
    input logic             pop_i,
    // Picks the word pushed in this clock as the tracked one
    input logic             pick_i
);
  `include "srdc_formal.svh"

  logic full, empty;
  logic [ DataW-1:0] data_out;
  logic [CountW-1:0] count;

  srdc_fifo #(
      .T    (logic [DataW-1:0]),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  // Start in reset
  `FORMAL_START(clk_i, rst_ni)

  // Usage rules of the FIFO
  `FORMAL_ASSUME(PushWhenRoom, !push_i || !full || clear_i, clk_i, rst_ni)
  `FORMAL_ASSUME(PopWhenData, !pop_i || !empty || clear_i, clk_i, rst_ni)

  // Reference level
  logic push, pop;
  logic [CountW-1:0] level_q;

  assign push = push_i && !clear_i;
  assign pop  = pop_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else if (clear_i) level_q <= '0;
    else level_q <= level_q + CountW'(push) - CountW'(pop);
  end

  // Tracked word and the words still ahead of it
  logic tracked_q;
  logic [DataW-1:0] tracked_data_q;
  logic [CountW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (clear_i) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (push && pick_i) begin
        tracked_q <= 1'b1;
        tracked_data_q <= data_i;
`ifndef CONTROL
        ahead_q <= level_q - CountW'(pop);
`else
        // Control run: the tracked word is placed one too far back and must be caught
        ahead_q <= level_q - CountW'(pop) + 1'b1;
`endif
      end
    end else if (pop) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Level and flags
  `FORMAL_ASSERT(CountMatches, count == level_q, clk_i, rst_ni)
  `FORMAL_ASSERT(FullMatches, full == (level_q == CountW'(Depth)), clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyMatches, empty == (level_q == '0), clk_i, rst_ni)

  // The tracked word stays inside and reaches the head after exactly the words ahead of it
  `FORMAL_ASSERT(TrackedInside, !tracked_q || ahead_q < level_q, clk_i, rst_ni)
  `FORMAL_ASSERT(TrackedAtHead, !tracked_q || ahead_q != '0 || data_out == tracked_data_q, clk_i,
                 rst_ni)

endmodule
