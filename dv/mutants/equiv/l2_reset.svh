// Lag-two reset check for srdc_engine_ctl, included just before its endmodule

// Start in reset
logic formal_init_q = 1'b1;

always @(posedge clk_i) formal_init_q <= 1'b0;

always @* if (formal_init_q) assume (!rst_ni);

// ACS writes since reset, saturating at two
logic [1:0] l2_writes_q;
logic l2_write;
logic l2_read;

assign l2_write = ctl_q[EngStageAcs].step && !ctl_q[EngStageAcs].pad;
assign l2_read = ctl_q[EngStageCand].step && !ctl_q[EngStageCand].pad && !ctl_q[EngStageCand].step0 &&
    !ctl_q[EngStageCand].step1;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) l2_writes_q <= '0;
  else if (l2_write && l2_writes_q != 2'd2) l2_writes_q <= l2_writes_q + 1'b1;
end

// A real step selects the current or previous lag-two term only once it has been written.
// The control tasks drop the write condition to show that each assertion is reachable.
`ifdef L2_CUR_CONTROL
localparam logic [1:0] CurWrites = 2'd3;
`else
localparam logic [1:0] CurWrites = 2'd1;
`endif
`ifdef L2_PREV_CONTROL
localparam logic [1:0] PrevWrites = 2'd3;
`else
localparam logic [1:0] PrevWrites = 2'd2;
`endif

always @(posedge clk_i) begin
  if (rst_ni && !formal_init_q) begin
    cur_written : assert (!(l2_read && l2_write) || l2_writes_q >= CurWrites);
    prev_written : assert (!(l2_read && !l2_write) || l2_writes_q >= PrevWrites);
  end
end
