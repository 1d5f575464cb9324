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
    input logic                    flush_req_i,
    input logic                    raise_i,
    input logic    [    SlotW-1:0] raise_slot_i,
    input status_t                 raise_status_i,
    // Picks the entry written in this clock as the tracked one
    input logic                    pick_i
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
      .raise_i           (raise_i),
      .raise_slot_i      (raise_slot_i),
      .raise_status_i    (raise_status_i),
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
`ifndef CONTROL_CLOSE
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
  localparam int unsigned EntryW = AxisDataW + AxisKeepW + KeepLsb;

  assign written_keep = u_out_fifo.wr_entry[KeepLsb+:AxisKeepW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dropped_q <= 1'b0;
    else if (flush_i) dropped_q <= 1'b0;
    else if (push_i) dropped_q <= !push_last_i && (dropped_q || (data_beat && !u_out_fifo.wr_en));
  end

  `FORMAL_ASSERT(DroppingMatches, dropped_q == u_out_fifo.dropping_q, clk_i, rst_ni)
  `FORMAL_ASSERT(DroppingInPacket, !dropped_q || in_packet_q, clk_i, rst_ni)
  `FORMAL_ASSERT(WrittenColumnsPrefix, !(dropped_q && u_out_fifo.wr_en) || written_keep == '0,
                 clk_i, rst_ni)

`ifdef FLUSH
  // Closing beat of a datapath reset request
  // We follow the packet open at the port. Under a request the beat presented when it came may
  // still leave, and any other beat must be the TKEEP-zero closing beat of the open packet with
  // TRUNCATED. The acknowledge comes only once no packet is open, and nothing leaves after it.
  logic port_pop, port_open_q, request_q, presented_q, flush_acked_q;
  logic [TagW-1:0] port_tag_q;
  logic [1:0] request_pops_q;
  logic presented_beat, cut_beat;
  status_t port_status;

  assign port_pop = tvalid && m_axis_tready_i;
  assign port_status = tuser[AxisUserW-1-:StatusW];
`ifndef CONTROL_FLUSH
  assign presented_beat = request_q ? presented_q && request_pops_q == '0 : tvalid;
`else
  // Control run: the presented beat is taken for a closing beat
  assign presented_beat = 1'b0;
`endif
  assign cut_beat = flush_req_i && port_pop && !presented_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q    <= 1'b0;
      port_tag_q     <= '0;
      request_q      <= 1'b0;
      presented_q    <= 1'b0;
      request_pops_q <= '0;
      flush_acked_q  <= 1'b0;
    end else if (flush_i) begin
      port_open_q    <= 1'b0;
      request_q      <= 1'b0;
      request_pops_q <= '0;
      flush_acked_q  <= 1'b0;
    end else begin
      if (port_pop) begin
        port_open_q <= !tlast;
        port_tag_q  <= tuser[TagW-1:0];
      end
      request_q <= flush_req_i;
      if (flush_req_i && !request_q) presented_q <= tvalid;
      if (!flush_req_i) request_pops_q <= '0;
      else if (port_pop && request_pops_q != 2'd3) request_pops_q <= request_pops_q + 1'b1;
      flush_acked_q <= flush_req_i && (flush_acked_q || flush_ack);
    end
  end

  `FORMAL_ASSERT(
      CutBeatClosesOpenPacket,
      !cut_beat || (port_open_q && tkeep == '0 && tlast && port_status[StTruncated] && tuser[TagW-1:0] == port_tag_q),
      clk_i, rst_ni)
  `FORMAL_ASSERT(TwoBeatsPerRequest, request_pops_q <= 2'd2, clk_i, rst_ni)
  `FORMAL_ASSERT(AckWithPacketClosed, !flush_ack || !port_open_q, clk_i, rst_ni)
  `FORMAL_ASSERT(QuietAfterAck, !flush_acked_q || !tvalid, clk_i, rst_ni)
`endif

`ifdef ORDER
  // Entries written and not yet taken at the port
  // A datapath reset request adds a closing beat of its own, so we stop counting from the request
  // until flush_i.
  localparam int unsigned OutstandingW = $clog2(Depth + 4);

  logic counting_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic pop;

  assign pop = tvalid && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= 1'b1;
      outstanding_q <= '0;
    end else if (flush_i) begin
      counting_q <= 1'b1;
      outstanding_q <= '0;
    end else begin
      if (flush_req_i) counting_q <= 1'b0;
      outstanding_q <= outstanding_q + OutstandingW'(u_out_fifo.wr_en) - OutstandingW'(pop);
    end
  end

  // Tracked entry and the entries still ahead of it
  logic tracked_q;
  logic [EntryW-1:0] tracked_entry_q;
  logic [OutstandingW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_entry_q <= '0;
      ahead_q <= '0;
    end else if (flush_i || flush_req_i) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (counting_q && u_out_fifo.wr_en && pick_i) begin
        tracked_q <= 1'b1;
        tracked_entry_q <= u_out_fifo.wr_entry;
`ifndef CONTROL_ORDER
        ahead_q <= outstanding_q - OutstandingW'(pop);
`else
        // Control run: an entry taken in the same clock is still counted ahead
        ahead_q <= outstanding_q;
`endif
      end
    end else if (pop) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Every written entry reaches the port once and in order
  `FORMAL_ASSERT(TrackedInside, !tracked_q || ahead_q < outstanding_q, clk_i, rst_ni)
  `FORMAL_ASSERT(TrackedTakenInOrder,
                 !(tracked_q && ahead_q == '0 && pop) || u_out_fifo.out_q == tracked_entry_q,
                 clk_i, rst_ni)

  // Where the tracked entry sits: the port flop, the second prefetch flop, the RAM read data, or
  // the RAM itself counted from the read pointer. These facts make the proof inductive.
  logic [EntryW-1:0] ram[Depth];
  logic [EntryW-1:0] at_ahead;
  logic [2:0] committed;
  int unsigned ram_base, wr_expected;

  always_comb begin
    for (int i = 0; i < Depth; i++) ram[i] = u_out_fifo.u_ram.gen_flops.mem_q[i];
  end

  assign committed = 3'(u_out_fifo.out_valid_q) + 3'(u_out_fifo.next_valid_q) +
      3'(u_out_fifo.inflight_q);

  always_comb begin
    int unsigned k;
    k = 32'(ahead_q);
    at_ahead = '0;
    ram_base = 32'(u_out_fifo.rd_ptr_q);
    if (u_out_fifo.out_valid_q && k == 0) begin
      at_ahead = u_out_fifo.out_q;
    end else begin
      if (u_out_fifo.out_valid_q) k = k - 1;
      if (u_out_fifo.next_valid_q && k == 0) begin
        at_ahead = u_out_fifo.next_q;
      end else begin
        if (u_out_fifo.next_valid_q) k = k - 1;
        if (u_out_fifo.inflight_q && k == 0) begin
          at_ahead = u_out_fifo.rd_entry;
        end else begin
          if (u_out_fifo.inflight_q) k = k - 1;
          ram_base = ram_base + k;
          if (ram_base >= Depth) ram_base = ram_base - Depth;
          at_ahead = ram[ram_base[$clog2(Depth)-1:0]];
        end
      end
    end
    wr_expected = 32'(u_out_fifo.rd_ptr_q) + 32'(u_out_fifo.count_q);
    if (wr_expected >= Depth) wr_expected = wr_expected - Depth;
  end

  `FORMAL_ASSERT(OutstandingMatches,
                 !counting_q || 32'(outstanding_q) == 32'(u_out_fifo.count_q) + 32'(committed),
                 clk_i, rst_ni)
  `FORMAL_ASSERT(PointersInRange,
                 32'(u_out_fifo.wr_ptr_q) < Depth && 32'(u_out_fifo.rd_ptr_q) < Depth, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(PointersMatch, 32'(u_out_fifo.wr_ptr_q) == wr_expected, clk_i, rst_ni)
  `FORMAL_ASSERT(PrefetchInOrder,
                 !counting_q || !u_out_fifo.next_valid_q || u_out_fifo.out_valid_q, clk_i, rst_ni)
  `FORMAL_ASSERT(PrefetchBounded, committed <= 3'd2, clk_i, rst_ni)
  `FORMAL_ASSERT(TrackedCounted, !tracked_q || counting_q, clk_i, rst_ni)
  `FORMAL_ASSERT(TrackedLocated, !tracked_q || at_ahead == tracked_entry_q, clk_i, rst_ni)

`endif

endmodule
