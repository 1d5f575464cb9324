// Output FIFO and AXI4-Stream master.
// Beats from the reassembly go into one RAM and are prefetched into two flops,
// the front one of which drives the port. A data beat that finds the data area
// full is dropped with the rest of its sector, and the sector's TLAST then
// goes in as a TKEEP-zero closing beat with OVERFLOW, using the entries held
// in reserve above the data area. The reserve has a place for the closing beat
// of every sector the sequencer can have in flight. On a datapath reset request
// we let the presented beat go, close an open packet with a TKEEP-zero beat that
// carries TRUNCATED and every status bit its sector has raised so far, and then
// pulse flush_ack_o once.
module srdc_out_fifo
  import srdc_pkg::*;
#(
    parameter int unsigned DataDepth = 256,
    parameter int unsigned ReserveDepth = MaxInFlight + 2,
    localparam int unsigned Depth = DataDepth + ReserveDepth,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Beats from the reassembly
    input  logic                    push_i,
    input  logic    [AxisDataW-1:0] push_data_i,
    input  logic    [AxisKeepW-1:0] push_keep_i,
    input  logic                    push_last_i,
    input  logic    [     TagW-1:0] push_tag_i,
    input  status_t                 push_status_i,
    input  logic                    push_has_slot_i,
    input  logic    [    SlotW-1:0] push_slot_i,
    output logic                    close_ready_o,

    // Status raised for a slot's sector before its closing beat
    input logic                raise_i,
    input logic    [SlotW-1:0] raise_slot_i,
    input status_t             raise_status_i,

    // AXI4-Stream master
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [AxisDataW-1:0] m_axis_tdata_o,
    output logic [AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic [AxisUserW-1:0] m_axis_tuser_o,

    // Sector completion and datapath reset
    output logic               sector_done_o,
    output sector_done_t       sector_done_info_o,
    output logic         [2:0] overflow_cols_o,
    input  logic               flush_req_i,
    output logic               flush_ack_o
);
  `include "srdc_assert.svh"

  // Entry layout in the RAM
  localparam int unsigned EntryW = AxisDataW + AxisKeepW + 1 + TagW + StatusW + 1 + SlotW;

  typedef logic [EntryW-1:0] entry_t;

  function automatic entry_t pack_entry(logic [AxisDataW-1:0] data, logic [AxisKeepW-1:0] keep,
                                        logic last, logic [TagW-1:0] tag, status_t status,
                                        logic has_slot, logic [SlotW-1:0] slot);
    return {data, keep, last, tag, status, has_slot, slot};
  endfunction

  // Columns of a beat, counted on the track 0 lanes
  function automatic logic [2:0] keep_cols(logic [AxisKeepW-1:0] keep);
    logic [2:0] cols;
    cols = '0;
    for (int i = 0; i < ColsPerBeat; i++) begin
      cols += 3'(keep[2*i]);
    end
    return cols;
  endfunction

  // Write side
  logic dropping_q, dropping_d;
  logic   wr_en;
  entry_t wr_entry;
  logic [AddrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic data_room, close_room;
  logic push_data_beat, beat_fits, drop_beat;
  status_t close_status;
  logic [2:0] dropped_cols;

  assign data_room      = 32'(count_q) < DataDepth;
  assign close_room     = 32'(count_q) < Depth;

  // The reassembly decides a TLAST one clock before it is pushed, and one more beat can land in
  // between, so we keep one entry of slack
  assign close_ready_o  = 32'(count_q) < Depth - 1;

  assign push_data_beat = push_i && (push_keep_i != '0);
  assign beat_fits      = !dropping_q && data_room;
  assign drop_beat      = push_data_beat && !beat_fits;
  assign close_status   = push_status_i | status_t'(1 << StOverflow);

  always_comb begin
    wr_en = 1'b0;
    wr_entry = pack_entry(
      push_data_i,
      push_keep_i,
      push_last_i,
      push_tag_i,
      push_last_i ? push_status_i : '0,
      push_has_slot_i,
      push_slot_i
    );
    dropping_d = dropping_q;
    dropped_cols = '0;

    if (push_i) begin
      if (!push_data_beat) begin
        wr_en = close_room;
      end else if (beat_fits) begin
        wr_en = 1'b1;
      end else begin
        dropped_cols = keep_cols(push_keep_i);
        dropping_d   = !push_last_i;
        if (push_last_i) begin
          wr_en = close_room;
          wr_entry =
              pack_entry('0, '0, 1'b1, push_tag_i, close_status, push_has_slot_i, push_slot_i);
        end
      end
    end
  end

  // Read side with two prefetch flops
  logic out_valid_q, next_valid_q, inflight_q;
  entry_t out_q, next_q;
  entry_t rd_entry;
  logic pop, rd_en, rd_arrive, load_out;
  logic [1:0] committed;

  // Port fields
  logic [AxisDataW-1:0] out_data;
  logic [AxisKeepW-1:0] out_keep;
  logic out_last;
  logic [TagW-1:0] out_tag;
  status_t out_status;
  logic out_has_slot;
  logic [SlotW-1:0] out_slot;

  // Packet state at the port
  logic pkt_open_q;
  logic [TagW-1:0] open_tag_q;
  logic open_has_slot_q;
  logic [SlotW-1:0] open_slot_q;
  logic [LenW-1:0] cols_sent_q;
  logic close_now;
  logic flush_acked_q, ack_now;
  entry_t flush_close;

  assign pop = out_valid_q && m_axis_tready_i;
  assign committed = 2'(out_valid_q) + 2'(next_valid_q) + 2'(inflight_q);
  assign rd_en = (count_q != '0) && (committed - 2'(pop) <= 2'd1) && !flush_req_i;
  assign rd_arrive = inflight_q;
  assign load_out = !out_valid_q || pop;

  // After the presented beat, a flush closes an open packet before anything else goes out
  assign close_now = flush_req_i && load_out && (pop ? !out_last : pkt_open_q);

  // Status bits raised per slot since its sector began, kept for a cut packet
  status_t [NumSlots-1:0] raised_q;
  logic [SlotW-1:0] close_slot;
  status_t cut_status;

  assign close_slot = pop ? out_slot : open_slot_q;
  assign cut_status = raised_q[close_slot] | status_t'(1 << StTruncated);

  // The packet to close may be the one whose first beat leaves in this very clock
  assign flush_close = pop ? pack_entry(
      '0, '0, 1'b1, out_tag, cut_status, out_has_slot, out_slot
  ) : pack_entry(
      '0, '0, 1'b1, open_tag_q, cut_status, open_has_slot_q, open_slot_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_q <= '0;
    end else if (flush_i) begin
      raised_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (pop && out_last && out_has_slot && out_slot == SlotW'(s)) begin
          raised_q[s] <= '0;
        end
        if (raise_i && raise_slot_i == SlotW'(s)) begin
          raised_q[s] <= raised_q[s] | raise_status_i;
        end
        if (drop_beat && push_has_slot_i && push_slot_i == SlotW'(s)) begin
          raised_q[s][StOverflow] <= 1'b1;
        end
      end
    end
  end

  srdc_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_entry),
      .re_i   (rd_en),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_entry)
  );

  function automatic logic [AddrW-1:0] next_addr(logic [AddrW-1:0] addr);
    return (32'(addr) == Depth - 1) ? '0 : addr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      dropping_q <= 1'b0;
      inflight_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      dropping_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_ptr_q <= next_addr(wr_ptr_q);
      end
      if (rd_en) begin
        rd_ptr_q <= next_addr(rd_ptr_q);
      end
      count_q    <= count_q + CountW'(wr_en) - CountW'(rd_en);
      dropping_q <= dropping_d;
      inflight_q <= rd_en;
    end
  end

  // Prefetch flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (load_out) begin
      if (close_now) begin
        out_valid_q <= 1'b1;
      end else if (flush_req_i) begin
        out_valid_q <= 1'b0;
      end else if (next_valid_q) begin
        out_valid_q  <= 1'b1;
        next_valid_q <= rd_arrive;
      end else begin
        out_valid_q <= rd_arrive;
      end
    end else if (rd_arrive) begin
      next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_out) begin
      if (close_now) begin
        out_q <= flush_close;
      end else if (next_valid_q) begin
        out_q <= next_q;
      end else begin
        out_q <= rd_entry;
      end
    end
    if (rd_arrive && (next_valid_q || !load_out)) begin
      next_q <= rd_entry;
    end
  end

  assign {out_data, out_keep, out_last, out_tag, out_status, out_has_slot, out_slot} = out_q;

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o = out_data;
  assign m_axis_tkeep_o = out_keep;
  assign m_axis_tlast_o = out_last;
  assign m_axis_tuser_o = {out_status, out_tag};

  // Sector accounting at the port
  logic [LenW-1:0] cols_total;

  assign cols_total = cols_sent_q + LenW'(keep_cols(out_keep));

  // One acknowledge per request. It can only follow the closing beat's sector_done_o by a clock or
  // more, because the port must be empty when it is decided.
  assign ack_now = flush_req_i && !flush_acked_q && !out_valid_q && !pkt_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_open_q         <= 1'b0;
      open_tag_q         <= '0;
      open_has_slot_q    <= 1'b0;
      open_slot_q        <= '0;
      cols_sent_q        <= '0;
      sector_done_o      <= 1'b0;
      sector_done_info_o <= '0;
      overflow_cols_o    <= '0;
      flush_ack_o        <= 1'b0;
      flush_acked_q      <= 1'b0;
    end else if (flush_i) begin
      pkt_open_q      <= 1'b0;
      cols_sent_q     <= '0;
      sector_done_o   <= 1'b0;
      overflow_cols_o <= '0;
      flush_ack_o     <= 1'b0;
      flush_acked_q   <= 1'b0;
    end else begin
      sector_done_o   <= 1'b0;
      overflow_cols_o <= dropped_cols;
      if (pop) begin
        pkt_open_q      <= !out_last;
        open_tag_q      <= out_tag;
        open_has_slot_q <= out_has_slot;
        open_slot_q     <= out_slot;
        cols_sent_q     <= out_last ? '0 : cols_total;
        if (out_last) begin
          sector_done_o               <= 1'b1;
          sector_done_info_o.has_slot <= out_has_slot;
          sector_done_info_o.slot     <= out_slot;
          sector_done_info_o.tag      <= out_tag;
          sector_done_info_o.status   <= out_status;
          sector_done_info_o.columns  <= cols_total;
        end
      end
      flush_ack_o   <= ack_now;
      flush_acked_q <= flush_req_i && (flush_acked_q || ack_now);
    end
  end

  // AXI4-Stream rules
  `SRDC_ASSERT(AxisValidHeld, m_axis_tvalid_o && !m_axis_tready_i && !flush_i |=> m_axis_tvalid_o,
               clk_i, rst_ni)
  `SRDC_ASSERT(AxisDataHeld, m_axis_tvalid_o && !m_axis_tready_i && !flush_i |=> $stable
                             ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}),
               clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(AxisValidKnown, m_axis_tvalid_o, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(AxisPayloadKnown, m_axis_tvalid_o ? {m_axis_tkeep_o, m_axis_tlast_o} : '0,
                     clk_i, rst_ni)
  `SRDC_ASSERT(UserStatusOnlyOnLast, m_axis_tvalid_o && !m_axis_tlast_o |-> out_status == '0,
               clk_i, rst_ni)

  // FIFO bookkeeping
  `SRDC_ASSERT(CountInRange, 32'(count_q) <= Depth, clk_i, rst_ni)
  `SRDC_ASSERT(NoWriteWhenFull, wr_en |-> close_room, clk_i, rst_ni)
  `SRDC_ASSERT(NoReadWhenEmpty, rd_en |-> count_q != '0, clk_i, rst_ni)
  `SRDC_ASSERT(EmptySectorOutsidePacket, push_i && !push_data_beat |-> !dropping_q, clk_i, rst_ni)
  `SRDC_ASSERT(PrefetchNoOverflow, rd_arrive && !load_out |-> !next_valid_q, clk_i, rst_ni)

  // Every TLAST that comes in goes into the RAM, as a data beat or as a closing beat
  `SRDC_ASSERT(TlastNeverLost, push_i && push_last_i |-> wr_en, clk_i, rst_ni)
  `SRDC_ASSERT(NoEmptyBeatMidSector, push_i && push_keep_i == '0 |-> push_last_i, clk_i, rst_ni)

  // Datapath reset handshake
  `SRDC_ASSERT(FlushAckOnRequest, flush_ack_o |-> flush_req_i, clk_i, rst_ni)
  `SRDC_ASSERT(FlushAckPulse, flush_ack_o |=> !flush_ack_o, clk_i, rst_ni)
  `SRDC_ASSERT(QuietAfterAck, flush_acked_q |-> !m_axis_tvalid_o && !sector_done_o, clk_i, rst_ni)

  `SRDC_COVER(CoverDrop, drop_beat, clk_i, rst_ni)
  `SRDC_COVER(CoverDropOnLast, drop_beat && push_last_i, clk_i, rst_ni)
  `SRDC_COVER(CoverFlushClose, close_now, clk_i, rst_ni)
  `SRDC_COVER(CoverReserveExhausted, !close_ready_o, clk_i, rst_ni)
  `SRDC_COVER(CoverFlushCloseRaised, close_now && raised_q[close_slot] != '0, clk_i, rst_ni)

endmodule
