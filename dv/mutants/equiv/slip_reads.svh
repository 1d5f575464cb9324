// Slip check for the srdc_timing_loop mutant M56, included in srdc_col_assembly just before its
// endmodule

// Start in reset
logic formal_init_q = 1'b1;

always @(posedge clk_i) formal_init_q <= 1'b0;

always @* if (formal_init_q) assume (!rst_ni);

// Clocks in which the mutated loop drives a stray slip. It sets slip_o in the clock after a flush
// clock, or from reset until the first clock edge after it, depending on which of its two
// clears the mutant replaces.
logic flushed_q;
logic flushed2_q;
logic released_q;
logic stray;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    flushed_q  <= 1'b0;
    flushed2_q <= 1'b0;
    released_q <= 1'b0;
  end else begin
    flushed_q  <= flush_i;
    flushed2_q <= flushed_q;
    released_q <= 1'b1;
  end
end

// The control moves the stray slip one clock later, where a run start may have opened a sector
`ifdef CONTROL
assign stray = flushed2_q;
`elsif STRAY_AFTER_RESET
assign stray = !released_q;
`else
assign stray = flushed_q;
`endif

always @* begin
  if (!formal_init_q) begin
    stray_slip_dropped : assert (!(stray && open_q && !ended_q && has_slot_q));
  end
end
