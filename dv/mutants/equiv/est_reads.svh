// Read checks for the estimator mutants, included just before the mutated unit's endmodule

// Start in reset
logic formal_init_q = 1'b1;

always @(posedge clk_i) formal_init_q <= 1'b0;

always @* if (formal_init_q) assume (!rst_ni);

`ifdef MUTANT_M60
// The loader's copy flag is loaded in the clock that opens a sector, unless a flush takes that
// clock. The flag is read only while ld_busy_q is set, so it must have been loaded by then.
logic copy_loaded_q;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) copy_loaded_q <= 1'b0;
  else if (sector_open && !flush_i) copy_loaded_q <= 1'b1;
end

always @* begin
  if (rst_ni && !formal_init_q) begin
`ifdef CONTROL
    copy_read : assert (!(ld_req && ld_busy_q));
`else
    copy_read : assert (!(ld_req && ld_busy_q) || copy_loaded_q);
`endif
  end
end
`endif

`ifdef MUTANT_M62
// The residual of column 4j-2 differs only in a sector's first step, where that column lies before
// the sector. f_prod reads it only against a nonzero decision of the other track in f_dec_q[0],
// which is the first step's column 4j-1 and so must be zero.
logic f_loaded_q;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) f_loaded_q <= 1'b0;
  else if (e_step_q) f_loaded_q <= 1'b1;
end

always @* begin
  if (rst_ni && !formal_init_q && f_loaded_q && f_first_q) begin
    first_residual_unread : assert (f_dec_q[0] == '0);
  end
end
`endif
