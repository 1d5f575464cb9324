// Equivalence miter of srdc_out_fifo against a mutated copy of it, at a small data area
module srdc_m41_miter
  import srdc_pkg::*;
#(
    parameter int unsigned DataDepth = 4,
    parameter int unsigned ReserveDepth = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input logic                    push_i,
    input logic    [AxisDataW-1:0] push_data_i,
    input logic    [AxisKeepW-1:0] push_keep_i,
    input logic                    push_last_i,
    input logic    [     TagW-1:0] push_tag_i,
    input status_t                 push_status_i,
    input logic                    push_has_slot_i,
    input logic    [    SlotW-1:0] push_slot_i,
    input logic                    raise_i,
    input logic    [    SlotW-1:0] raise_slot_i,
    input status_t                 raise_status_i,
    input logic                    m_axis_tready_i,
    input logic                    flush_req_i
);

  localparam int unsigned Depth = DataDepth + ReserveDepth;

  // Everything the module drives, packed for one comparison
  typedef struct packed {
    logic close_ready;
    logic tvalid;
    logic [AxisDataW-1:0] tdata;
    logic [AxisKeepW-1:0] tkeep;
    logic tlast;
    logic [AxisUserW-1:0] tuser;
    logic sector_done;
    sector_done_t sector_done_info;
    logic [2:0] overflow_cols;
    logic flush_ack;
  } outputs_t;

  outputs_t gold, gate;

  srdc_out_fifo #(
      .DataDepth   (DataDepth),
      .ReserveDepth(ReserveDepth)
  ) u_gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .push_i            (push_i),
      .push_data_i       (push_data_i),
      .push_keep_i       (push_keep_i),
      .push_last_i       (push_last_i),
      .push_tag_i        (push_tag_i),
      .push_status_i     (push_status_i),
      .push_has_slot_i   (push_has_slot_i),
      .push_slot_i       (push_slot_i),
      .close_ready_o     (gold.close_ready),
      .raise_i           (raise_i),
      .raise_slot_i      (raise_slot_i),
      .raise_status_i    (raise_status_i),
      .m_axis_tvalid_o   (gold.tvalid),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (gold.tdata),
      .m_axis_tkeep_o    (gold.tkeep),
      .m_axis_tlast_o    (gold.tlast),
      .m_axis_tuser_o    (gold.tuser),
      .sector_done_o     (gold.sector_done),
      .sector_done_info_o(gold.sector_done_info),
      .overflow_cols_o   (gold.overflow_cols),
      .flush_req_i       (flush_req_i),
      .flush_ack_o       (gold.flush_ack)
  );

  srdc_out_fifo_mutant #(
      .DataDepth   (DataDepth),
      .ReserveDepth(ReserveDepth)
  ) u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .push_i            (push_i),
      .push_data_i       (push_data_i),
      .push_keep_i       (push_keep_i),
      .push_last_i       (push_last_i),
      .push_tag_i        (push_tag_i),
      .push_status_i     (push_status_i),
      .push_has_slot_i   (push_has_slot_i),
      .push_slot_i       (push_slot_i),
      .close_ready_o     (gate.close_ready),
      .raise_i           (raise_i),
      .raise_slot_i      (raise_slot_i),
      .raise_status_i    (raise_status_i),
      .m_axis_tvalid_o   (gate.tvalid),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (gate.tdata),
      .m_axis_tkeep_o    (gate.tkeep),
      .m_axis_tlast_o    (gate.tlast),
      .m_axis_tuser_o    (gate.tuser),
      .sector_done_o     (gate.sector_done),
      .sector_done_info_o(gate.sector_done_info),
      .overflow_cols_o   (gate.overflow_cols),
      .flush_req_i       (flush_req_i),
      .flush_ack_o       (gate.flush_ack)
  );

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @* if (init_q) assume (!rst_ni);

  // The RAM, its read register and the two prefetch entries have no reset. Both copies start
  // from the same arbitrary contents, because a difference there would not come from the mutant.
  logic ram_match;

  always_comb begin
    ram_match = u_gold.u_ram.rdata_o == u_gate.u_ram.rdata_o;
    for (int i = 0; i < Depth; i++) begin
      ram_match &= u_gold.u_ram.gen_flops.mem_q[i] == u_gate.u_ram.gen_flops.mem_q[i];
    end
  end

  always @* begin
    if (init_q) begin
      assume (ram_match);
      assume (u_gold.out_q == u_gate.out_q);
      assume (u_gold.next_q == u_gate.next_q);
    end
  end

  // Every register matches, and a read never lands while the second prefetch flop is full, so the
  // mutated clear of next_valid_q only ever writes the value the original writes. The pointers
  // stay inside the RAM, because a read past its end would differ between the copies.
  logic state_match;

  assign state_match =
      u_gold.wr_ptr_q == u_gate.wr_ptr_q && u_gold.rd_ptr_q == u_gate.rd_ptr_q &&
      u_gold.count_q == u_gate.count_q && u_gold.dropping_q == u_gate.dropping_q &&
      u_gold.inflight_q == u_gate.inflight_q && u_gold.out_valid_q == u_gate.out_valid_q &&
      u_gold.next_valid_q == u_gate.next_valid_q && u_gold.out_q == u_gate.out_q &&
      u_gold.next_q == u_gate.next_q && u_gold.raised_q == u_gate.raised_q &&
      u_gold.pkt_open_q == u_gate.pkt_open_q && u_gold.open_tag_q == u_gate.open_tag_q &&
      u_gold.open_has_slot_q == u_gate.open_has_slot_q &&
      u_gold.open_slot_q == u_gate.open_slot_q && u_gold.cols_sent_q == u_gate.cols_sent_q &&
      u_gold.flush_acked_q == u_gate.flush_acked_q && ram_match;

  // Checked from the first clock on, since under reset both copies show their reset values.
  // The control run keeps only the output check, so a mutant that is not equivalent must show
  // at the outputs.
  always @* begin
    outputs_equal : assert (gold == gate);
`ifndef OUTPUTS_ONLY
    state_equal : assert (state_match);
    pointers_in_range : assert (32'(u_gold.wr_ptr_q) < Depth && 32'(u_gold.rd_ptr_q) < Depth);
    no_read_into_full_prefetch : assert (!(u_gold.next_valid_q && u_gold.inflight_q));
`endif
  end

endmodule
