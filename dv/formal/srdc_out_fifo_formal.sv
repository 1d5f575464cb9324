// Port, reserve and prefix checks of srdc_out_fifo at a small data area
module srdc_out_fifo_formal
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
    input logic                    m_axis_tready_i,
    input logic                    flush_req_i
);
  `include "srdc_formal.svh"

  localparam int unsigned Depth = DataDepth + ReserveDepth;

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

  srdc_out_fifo #(
      .DataDepth   (DataDepth),
      .ReserveDepth(ReserveDepth)
  ) u_out_fifo (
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
      .close_ready_o     (close_ready),
      .m_axis_tvalid_o   (tvalid),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (tdata),
      .m_axis_tkeep_o    (tkeep),
      .m_axis_tlast_o    (tlast),
      .m_axis_tuser_o    (tuser),
      .sector_done_o     (sector_done),
      .sector_done_info_o(sector_done_info),
      .overflow_cols_o   (overflow_cols),
      .flush_req_i       (flush_req_i),
      .flush_ack_o       (flush_ack)
  );

  `FORMAL_START(clk_i, rst_ni)

  // What the reassembly promises
  // A closing beat is decided on close_ready_o and pushed one clock later. An empty beat is
  // always a closing beat and never falls inside a packet.
  logic close_ready_q;
  logic in_packet_q;
  logic data_beat;

  assign data_beat = push_i && push_keep_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else if (flush_i) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else begin
      close_ready_q <= close_ready;
      if (push_i) in_packet_q <= !push_last_i;
    end
  end

  // The control run drops the first promise, and a closing beat must then get lost
`ifndef CONTROL
  `FORMAL_ASSUME(CloseDecidedOnReady, !(push_i && push_last_i) || close_ready_q, clk_i, rst_ni)
`endif
  `FORMAL_ASSUME(EmptyBeatCloses, !push_i || push_keep_i != '0 || push_last_i, clk_i, rst_ni)
  `FORMAL_ASSUME(EmptyBeatOutsidePacket, !push_i || push_keep_i != '0 || !in_packet_q, clk_i,
                 rst_ni)

  // Port state one clock back
  logic stalled_q;
  logic [AxisDataW+AxisKeepW+AxisUserW:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      held_q <= '0;
    end else begin
      stalled_q <= tvalid && !m_axis_tready_i && !flush_i;
      held_q <= {tdata, tkeep, tlast, tuser};
    end
  end

  // A beat that was refused stays, unchanged, until it is taken
  `FORMAL_ASSERT(AxisHeld, !stalled_q || (tvalid && {tdata, tkeep, tlast, tuser} == held_q), clk_i,
                 rst_ni)

  // Every closing beat finds a reserved entry
  `FORMAL_ASSERT(TlastNeverLost, !(push_i && push_last_i) || u_out_fifo.wr_en, clk_i, rst_ni)
  `FORMAL_ASSERT(CountInRange, 32'(u_out_fifo.count_q) <= Depth, clk_i, rst_ni)

  // Once a data beat of a packet is dropped, nothing else of it goes in but a TKEEP-zero close
  logic dropped_q;
  logic [AxisKeepW-1:0] written_keep;

  // TKEEP sits above last, tag, status, has_slot and slot in a RAM entry
  localparam int unsigned KeepLsb = 1 + TagW + StatusW + 1 + SlotW;

  assign written_keep = u_out_fifo.wr_entry[KeepLsb+:AxisKeepW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dropped_q <= 1'b0;
    else if (flush_i) dropped_q <= 1'b0;
    else if (push_i) dropped_q <= !push_last_i && (dropped_q || (data_beat && !u_out_fifo.wr_en));
  end

  `FORMAL_ASSERT(WrittenColumnsPrefix, !(dropped_q && u_out_fifo.wr_en) || written_keep == '0,
                 clk_i, rst_ni)

endmodule
