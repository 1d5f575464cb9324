// Closing-beat promises of srdc_reassembly to the output FIFO
module srdc_reassembly_formal
  import srdc_pkg::*;
#(
    parameter int unsigned BlockFifoDepth = 2
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic                                      rec_valid_i,
    input dispatch_t                                 rec_i,
    input logic      [NumEngines-1:0]                ob_blk_done_i,
    input logic      [NumEngines-1:0][          6:0] ob_blk_ncol_i,
    input logic      [NumEngines-1:0]                ob_blk_seg_last_i,
    input logic      [NumEngines-1:0][AxisDataW-1:0] ob_rdata_i,
    input logic                                      close_ready_i
);
  `include "srdc_formal.svh"

  logic rec_pop;
  logic [NumEngines-1:0] ob_re;
  logic [NumEngines-1:0][7:0] ob_raddr;
  logic [NumEngines-1:0] ob_blk_read;
  logic push;
  logic [AxisDataW-1:0] push_data;
  logic [AxisKeepW-1:0] push_keep;
  logic push_last;
  logic [TagW-1:0] push_tag;
  status_t push_status;
  logic push_has_slot;
  logic [SlotW-1:0] push_slot;

  srdc_reassembly #(
      .BlockFifoDepth(BlockFifoDepth)
  ) u_reassembly (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_pop_o        (rec_pop),
      .ob_blk_done_i    (ob_blk_done_i),
      .ob_blk_ncol_i    (ob_blk_ncol_i),
      .ob_blk_seg_last_i(ob_blk_seg_last_i),
      .ob_re_o          (ob_re),
      .ob_raddr_o       (ob_raddr),
      .ob_rdata_i       (ob_rdata_i),
      .ob_blk_read_o    (ob_blk_read),
      .push_o           (push),
      .push_data_o      (push_data),
      .push_keep_o      (push_keep),
      .push_last_o      (push_last),
      .push_tag_o       (push_tag),
      .push_status_o    (push_status),
      .push_has_slot_o  (push_has_slot),
      .push_slot_o      (push_slot),
      .close_ready_i    (close_ready_i)
  );

  `FORMAL_START(clk_i, rst_ni)

  // What the dispatch FIFO promises
  // Its head holds until popped, a segment record has a body, and an empty-sector record never
  // falls between the segments of one sector.
  logic rec_valid_q, rec_pop_q, sector_open_q;
  dispatch_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_pop_q <= 1'b0;
      rec_q <= '0;
      sector_open_q <= 1'b0;
    end else if (flush_i) begin
      rec_valid_q <= 1'b0;
      rec_pop_q <= 1'b0;
      sector_open_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_i;
      rec_pop_q <= rec_pop;
      rec_q <= rec_i;
      if (rec_pop) sector_open_q <= !rec_i.empty && !rec_i.last;
    end
  end

  `FORMAL_ASSUME(HeadHeld, !rec_valid_q || rec_pop_q || (rec_valid_i && rec_i == rec_q), clk_i,
                 rst_ni)
  `FORMAL_ASSUME(SegmentHasBody, !rec_valid_i || rec_i.empty || rec_i.body_len != '0, clk_i, rst_ni)
  // The control run drops the last promise, and an empty beat must then land inside a packet
`ifndef CONTROL
  `FORMAL_ASSUME(EmptyBetweenSectors, !(rec_valid_i && rec_i.empty) || !sector_open_q, clk_i,
                 rst_ni)
`endif

  // Packet state of the pushed beats, as the output FIFO sees it
  logic close_ready_q, in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else if (flush_i) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else begin
      close_ready_q <= close_ready_i;
      if (push) in_packet_q <= !push_last;
    end
  end

  // The output FIFO proofs assume exactly these three
  `FORMAL_ASSERT(CloseDecidedOnReady, !(push && push_last) || close_ready_q, clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyBeatCloses, !push || push_keep != '0 || push_last, clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyBeatOutsidePacket, !push || push_keep != '0 || !in_packet_q, clk_i, rst_ni)

  // The packet is open after the pending beat exactly while a sector is open or a segment is
  // being walked. This makes the proof inductive.
  logic open_after_beat;

  assign open_after_beat = u_reassembly.beat_valid_q ? !u_reassembly.beat_last_q : in_packet_q;

  `FORMAL_ASSERT(WalkOnHeldSegment,
                 !u_reassembly.started_q || (rec_valid_q && !rec_pop_q && !rec_q.empty), clk_i,
                 rst_ni)
  `FORMAL_ASSERT(WalkHasColumns, !u_reassembly.started_q || u_reassembly.col_left_q != '0, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(PacketMatchesRecords,
                 open_after_beat == (sector_open_q || u_reassembly.started_q), clk_i, rst_ni)

endmodule
