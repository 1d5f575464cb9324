// Dispatch records of srdc_detector, with the engines, reassembly and output FIFO left open
module srdc_detector_formal
  import srdc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input logic     eq_valid_i,
    input eq_beat_t eq_beat_i,
    input seg_hdr_t eq_hdr_i,
    input logic     rec_claim_i,
    input logic     m_axis_tready_i,
    input logic     flush_req_i
);
  `include "srdc_formal.svh"

  // The room control drops the equalizer's room rule and shrinks the record FIFO, so that bmc
  // reaches an overflow within its depth
`ifdef CONTROL_ROOM
  localparam int unsigned RecDepth = 4;
`else
  localparam int unsigned RecDepth = MaxInFlight + 16;
`endif

  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisKeepW-1:0] tkeep;
  logic tlast;
  logic [AxisUserW-1:0] tuser;
  logic sector_done;
  sector_done_t sector_done_info;
  logic [2:0] overflow_cols;
  logic overrun;
  logic obuf_overrun;
  logic flush_ack;
  logic rec_room;

  srdc_detector #(
      .RecDepth(RecDepth)
  ) u_det (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .eq_valid_i        (eq_valid_i),
      .eq_beat_i         (eq_beat_i),
      .eq_hdr_i          (eq_hdr_i),
      .rec_room_o        (rec_room),
      .rec_claim_i       (rec_claim_i),
      .m_axis_tvalid_o   (tvalid),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (tdata),
      .m_axis_tkeep_o    (tkeep),
      .m_axis_tlast_o    (tlast),
      .m_axis_tuser_o    (tuser),
      .sector_done_o     (sector_done),
      .sector_done_info_o(sector_done_info),
      .overflow_cols_o   (overflow_cols),
      .overrun_o         (overrun),
      .obuf_overrun_o    (obuf_overrun),
      .flush_req_i       (flush_req_i),
      .flush_ack_o       (flush_ack)
  );

  `FORMAL_START(clk_i, rst_ni)

  // Dispatch state
  logic beat_empty, beat_data, beat_start;
  logic hold_valid, hold_eos, hold_last, seg_close, seg_first, empty_held;
  logic [$clog2(SegMaxCols + 1)-1:0] seg_cols;

  assign beat_empty = u_det.u_dispatch.beat_empty;
  assign beat_data  = u_det.u_dispatch.beat_data;
  assign beat_start = u_det.u_dispatch.beat_start;
  assign hold_valid = u_det.u_dispatch.hold_valid_q;
  assign hold_eos   = u_det.u_dispatch.hold_eos_q;
  assign hold_last  = u_det.u_dispatch.hold_last_q;
  assign seg_close  = u_det.u_dispatch.seg_close;
  assign seg_first  = u_det.u_dispatch.seg_first_q;
  assign seg_cols   = u_det.u_dispatch.seg_cols_q;
  assign empty_held = u_det.u_dispatch.empty_q;

  // What the equalizer promises, as the dispatch's input assertions state it
  `FORMAL_ASSUME(EmptyIsOneBeat,
                 !beat_empty || (eq_beat_i.eos && eq_beat_i.last && eq_beat_i.ncol == '0), clk_i,
                 rst_ni)
  `FORMAL_ASSUME(StreamStartsWithColumns, !beat_start || eq_beat_i.ncol != '0, clk_i, rst_ni)
  `FORMAL_ASSUME(FullBeatsInsideStream,
                 !(beat_data && !eq_beat_i.eos) || 32'(eq_beat_i.ncol) == ColsPerBeat, clk_i,
                 rst_ni)
  `FORMAL_ASSUME(NoStartInsideStream, !beat_start || !hold_valid || hold_eos, clk_i, rst_ni)
  `FORMAL_ASSUME(NoBeatOutsideStream, !(beat_data && !beat_start) || (hold_valid && !hold_eos),
                 clk_i, rst_ni)
  `FORMAL_ASSUME(NoEmptyInsideStream, !beat_empty || !hold_valid || hold_eos, clk_i, rst_ni)
  `FORMAL_ASSUME(StreamFitsSegment, !hold_valid || 32'(seg_cols) <= SegMaxCols, clk_i, rst_ni)
  `FORMAL_ASSUME(WarmupBeforeBody, !seg_close || seg_first || 32'(seg_cols) > SegWarmup, clk_i,
                 rst_ni)
  `FORMAL_ASSUME(SomeEngineHasRoom, !beat_start || u_det.hdr_full != '1, clk_i, rst_ni)

  // The equalizer claims a record place, only while there is room, before each stream or empty
  // sector it sends. We count the claims not yet followed by their first beat.
  logic [6:0] unstarted_q;
  logic starts;

  assign starts = beat_start || beat_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unstarted_q <= '0;
    else if (flush_i) unstarted_q <= '0;
    else unstarted_q <= unstarted_q + 7'(rec_claim_i) - 7'(starts);
  end

`ifndef CONTROL_ROOM
  `FORMAL_ASSUME(ClaimWithRoom, !rec_claim_i || rec_room, clk_i, rst_ni)
`endif
  `FORMAL_ASSUME(StartsClaimed, !starts || unstarted_q != '0, clk_i, rst_ni)

  // The equalizer sends a sector's segments back to back, so no empty sector comes between them
  logic eq_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) eq_open_q <= 1'b0;
    else if (flush_i) eq_open_q <= 1'b0;
    else if (beat_data && eq_beat_i.eos) eq_open_q <= !eq_beat_i.last;
  end

`ifndef CONTROL
  `FORMAL_ASSUME(EmptyBetweenSectorsIn, !beat_empty || !eq_open_q, clk_i, rst_ni)
`endif

  // Records as pushed, against the reassembly's assumptions
  dispatch_t rec_in;
  logic rec_push, rec_open_q;

  assign rec_in   = u_det.u_dispatch.rec_in;
  assign rec_push = u_det.u_dispatch.rec_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_open_q <= 1'b0;
    else if (flush_i) rec_open_q <= 1'b0;
    else if (rec_push && !rec_in.empty) rec_open_q <= !rec_in.last;
  end

  `FORMAL_ASSERT(SegmentHasBody, !(rec_push && !rec_in.empty) || rec_in.body_len != '0, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(EmptyBetweenSectors, !(rec_push && rec_in.empty) || !rec_open_q, clk_i, rst_ni)
  // A held closing beat has passed the input but not yet left its record. This makes the proof
  // inductive.
  logic close_held;

  assign close_held = hold_valid && hold_eos;

  `FORMAL_ASSERT(RecordsFollowStreams,
                 close_held ? eq_open_q == !hold_last : rec_open_q == eq_open_q, clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyRecordOutsideSector, !empty_held || (!rec_open_q && !eq_open_q), clk_i,
                 rst_ni)
  `FORMAL_ASSERT(StreamHasColumns, !hold_valid || seg_cols != '0, clk_i, rst_ni)
  `FORMAL_ASSERT(OneRecordPerClock, !(seg_close && empty_held), clk_i, rst_ni)

  // The head of the record FIFO holds until popped, and every record in it has a body
  localparam int unsigned PtrW = $clog2(RecDepth);
  localparam int unsigned CountW = $clog2(RecDepth + 1);

  logic rec_valid, rec_pop, rec_valid_q, rec_pop_q;
  dispatch_t rec_head, rec_q;
  dispatch_t rec_mem[RecDepth];
  logic [CountW-1:0] rec_count;
  logic [PtrW-1:0] rec_rd, rec_wr;
  logic bodies_ok;
  int unsigned wr_expected;

  assign rec_valid = !u_det.u_dispatch.rec_empty;
  assign rec_head  = u_det.u_dispatch.rec_head;
  assign rec_pop   = u_det.u_dispatch.u_rec_fifo.do_pop;
  assign rec_count = u_det.u_dispatch.u_rec_fifo.count_q;
  assign rec_rd    = u_det.u_dispatch.u_rec_fifo.rd_ptr_q;
  assign rec_wr    = u_det.u_dispatch.u_rec_fifo.wr_ptr_q;

  always_comb begin
    for (int i = 0; i < RecDepth; i++) rec_mem[i] = u_det.u_dispatch.u_rec_fifo.mem_q[i];
  end

  always_comb begin
    bodies_ok = 1'b1;
    for (int i = 0; i < RecDepth; i++) begin
      int unsigned age;
      age = (i >= 32'(rec_rd)) ? i - 32'(rec_rd) : i + RecDepth - 32'(rec_rd);
      if (age < 32'(rec_count) && !rec_mem[i].empty && rec_mem[i].body_len == '0) begin
        bodies_ok = 1'b0;
      end
    end
    wr_expected = 32'(rec_rd) + 32'(rec_count);
    if (wr_expected >= RecDepth) wr_expected = wr_expected - RecDepth;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_pop_q   <= 1'b0;
      rec_q       <= '0;
    end else if (flush_i) begin
      rec_valid_q <= 1'b0;
      rec_pop_q   <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid;
      rec_pop_q   <= rec_pop;
      rec_q       <= rec_head;
    end
  end

  `FORMAL_ASSERT(HeadHeld, !rec_valid_q || rec_pop_q || (rec_valid && rec_head == rec_q), clk_i,
                 rst_ni)
  `FORMAL_ASSERT(StoredSegmentsHaveBodies, bodies_ok, clk_i, rst_ni)
  // Every claimed place is a record in the FIFO, a stream or empty sector on its way in, or a claim
  // whose first beat has not come yet. With the claims capped at the depth, no push finds it full.
  logic [CountW-1:0] claimed;
  int unsigned places;

  assign claimed = u_det.u_dispatch.claimed_q;
  assign places  = 32'(rec_count) + 32'(unstarted_q) + 32'(hold_valid) + 32'(empty_held);

`ifndef CONTROL_ROOM
  `FORMAL_ASSERT(RoomFollowsClaims, rec_room == (32'(claimed) < RecDepth), clk_i, rst_ni)
  `FORMAL_ASSERT(ClaimsCoverRecords, 32'(claimed) == places && 32'(claimed) <= RecDepth, clk_i,
                 rst_ni)
`endif
  `FORMAL_ASSERT(RecordFifoNoOverflow, !(rec_push && u_det.u_dispatch.rec_full), clk_i, rst_ni)

  `FORMAL_ASSERT(RecordPointers,
                 32'(rec_rd) < RecDepth && 32'(rec_wr) == wr_expected && 32'(rec_count) <= RecDepth,
                 clk_i, rst_ni)

endmodule
