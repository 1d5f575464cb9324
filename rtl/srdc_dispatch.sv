// Segment dispatch of the detector. Each segment stream from the equalizer goes to the engine
// with the fewest columns waiting, and every stream end and every empty sector leaves a record in
// the dispatch-order FIFO, which the reassembly follows to put the decoded segments back in order.
// The equalizer claims a record place before it starts a stream or sends an empty sector, so the
// FIFO cannot overflow.
module srdc_dispatch
  import srdc_pkg::*;
#(
    parameter int unsigned RecDepth = MaxInFlight + 16,
    parameter int unsigned LoadW = 16,
    localparam int unsigned RecCountW = $clog2(RecDepth + 1),
    localparam int unsigned SegColsW = $clog2(SegMaxCols + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Segment streams from the equalizer
    input  logic     eq_valid_i,
    input  eq_beat_t eq_beat_i,
    // The input buffers take the whole header, the dispatch reads only its sector fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_hdr_t eq_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     rec_room_o,
    input  logic     rec_claim_i,

    // Engine input buffers
    input  logic    [ NumEngines-1:0][LoadW-1:0] load_i,
    input  logic    [ NumEngines-1:0]            hdr_full_i,
    output logic    [ NumEngines-1:0]            hdr_push_o,
    output logic    [ NumEngines-1:0]            wr_valid_o,
    output eq_col_t [ColsPerBeat-1:0]            wr_col_o,
    output logic    [      NcolW-1:0]            wr_ncol_o,
    output logic                                 wr_sos_o,
    output logic                                 wr_eos_o,
    input  logic    [ NumEngines-1:0]            wr_overrun_i,

    // Dispatch-order records to the reassembly
    output logic      rec_valid_o,
    output dispatch_t rec_o,
    input  logic      rec_pop_i,

    // Segment status to the output FIFO
    output logic                raise_o,
    output logic    [SlotW-1:0] raise_slot_o,
    output status_t             raise_status_o,

    // Overrun flags
    input  logic [NumEngines-1:0] ob_overrun_i,
    output logic                  overrun_o,
    output logic                  obuf_overrun_o
);
  `include "srdc_assert.svh"

  // Incoming beat classes
  logic beat_empty, beat_data, beat_merge, beat_start;

  assign beat_empty = eq_valid_i && eq_beat_i.sos && eq_hdr_i.empty;
  assign beat_data  = eq_valid_i && !beat_empty;
  assign beat_start = beat_data && eq_beat_i.sos;

  // An eos beat without columns closes the beat we are holding back
  assign beat_merge = beat_data && !eq_beat_i.sos && eq_beat_i.eos && (eq_beat_i.ncol == '0);

  // Engine with the fewest columns waiting, the lower one on a tie. An engine whose header FIFO is
  // full is passed over, which can only matter when short segments pile up.
  // The pick drives the header push in the clock the loads arrive, so we compare engines 2 and 3
  // with engines 0 and 1 alongside the pair compares and then only select the result.
  logic [NumEngines-1:0][LoadW-1:0] load_key;
  logic [1:0][1:0] high_below_low;
  logic [EngineW-1:0] pick_low, pick_high, pick;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      load_key[e] = hdr_full_i[e] ? '1 : load_i[e];
    end
    for (int high = 0; high < 2; high++) begin
      for (int low = 0; low < 2; low++) begin
        high_below_low[high][low] = load_key[2+high] < load_key[low];
      end
    end
    pick_low  = (load_key[1] < load_key[0]) ? EngineW'(1) : EngineW'(0);
    pick_high = (load_key[3] < load_key[2]) ? EngineW'(3) : EngineW'(2);
    pick      = high_below_low[pick_high[0]][pick_low[0]] ? pick_high : pick_low;
  end

  always_comb begin
    hdr_push_o = '0;
    hdr_push_o[pick] = beat_start;
  end

  // Segment being received
  logic [ EngineW-1:0] seg_engine_q;
  logic [SegColsW-1:0] seg_cols_q;
  logic seg_first_q, seg_conv_q, seg_has_slot_q, seg_overrun_q;
  logic [SlotW-1:0] seg_slot_q;
  logic [ TagW-1:0] seg_tag_q;

  // Beat held back by one so that a trailing empty eos beat can be folded into it
  logic hold_valid_q, hold_sos_q, hold_eos_q, hold_last_q;
  logic [EngineW-1:0] hold_engine_q;
  logic [NcolW-1:0] hold_ncol_q;
  eq_col_t [ColsPerBeat-1:0] hold_col_q;
  status_t hold_status_q;
  logic hold_write, seg_close, close_overrun;

  assign hold_write    = hold_valid_q && (hold_eos_q || (beat_data && !beat_merge));
  assign seg_close     = hold_write && hold_eos_q;
  assign close_overrun = seg_overrun_q || (wr_overrun_i != '0);

  always_comb begin
    wr_valid_o = '0;
    wr_valid_o[hold_engine_q] = hold_write;
  end

  assign wr_col_o  = hold_col_q;
  assign wr_ncol_o = hold_ncol_q;
  assign wr_sos_o  = hold_sos_q;
  assign wr_eos_o  = hold_eos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      seg_engine_q  <= '0;
      seg_overrun_q <= 1'b0;
    end else if (flush_i) begin
      hold_valid_q  <= 1'b0;
      seg_engine_q  <= '0;
      seg_overrun_q <= 1'b0;
    end else begin
      if (beat_data && !beat_merge) begin
        hold_valid_q <= 1'b1;
      end else if (hold_write) begin
        hold_valid_q <= 1'b0;
      end
      if (beat_start) begin
        seg_engine_q  <= pick;
        seg_overrun_q <= 1'b0;
      end else if (hold_write && wr_overrun_i != '0) begin
        seg_overrun_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_data && !beat_merge) begin
      hold_engine_q <= beat_start ? pick : seg_engine_q;
      hold_sos_q    <= eq_beat_i.sos;
      hold_eos_q    <= eq_beat_i.eos;
      hold_last_q   <= eq_beat_i.last;
      hold_status_q <= eq_beat_i.status;
      hold_ncol_q   <= eq_beat_i.ncol;
      hold_col_q    <= eq_beat_i.col;
    end else if (beat_merge) begin
      hold_eos_q    <= 1'b1;
      hold_last_q   <= eq_beat_i.last;
      hold_status_q <= eq_beat_i.status;
    end
    if (beat_start) begin
      seg_first_q    <= eq_hdr_i.first;
      seg_conv_q     <= eq_hdr_i.conv;
      seg_has_slot_q <= eq_hdr_i.has_slot;
      seg_slot_q     <= eq_hdr_i.slot;
      seg_tag_q      <= eq_hdr_i.tag;
      seg_cols_q     <= SegColsW'(eq_beat_i.ncol);
    end else if (beat_data) begin
      seg_cols_q <= seg_cols_q + SegColsW'(eq_beat_i.ncol);
    end
  end

  // Dispatch-order records, each pushed one clock after the beat that closes it
  logic empty_q;
  dispatch_t empty_rec_q, seg_rec, rec_in, rec_head;
  logic rec_push, rec_full, rec_empty;
  logic [RecCountW-1:0] rec_count;
  logic [ SegColsW-1:0] body_cols;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b0;
    end else if (flush_i) begin
      empty_q <= 1'b0;
    end else begin
      empty_q <= beat_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_empty) begin
      empty_rec_q          <= '0;
      empty_rec_q.empty    <= 1'b1;
      empty_rec_q.has_slot <= eq_hdr_i.has_slot;
      empty_rec_q.slot     <= eq_hdr_i.slot;
      empty_rec_q.tag      <= eq_hdr_i.tag;
      empty_rec_q.status   <= eq_hdr_i.status | eq_beat_i.status;
      empty_rec_q.first    <= 1'b1;
      empty_rec_q.last     <= 1'b1;
      empty_rec_q.conv     <= eq_hdr_i.conv;
    end
  end

  assign body_cols = seg_first_q ? seg_cols_q : seg_cols_q - SegColsW'(SegWarmup);

  always_comb begin
    seg_rec          = '0;
    seg_rec.engine   = hold_engine_q;
    seg_rec.has_slot = seg_has_slot_q;
    seg_rec.slot     = seg_slot_q;
    seg_rec.tag      = seg_tag_q;
    seg_rec.status   = hold_status_q | (close_overrun ? status_t'(1 << StOverrun) : '0);
    seg_rec.first    = seg_first_q;
    seg_rec.last     = hold_last_q;
    seg_rec.conv     = seg_conv_q;
    seg_rec.body_len = (32'(body_cols) > SegBody) ? BodyLenW'(SegBody) : BodyLenW'(body_cols);
  end

  assign rec_push = seg_close || empty_q;
  assign rec_in   = empty_q ? empty_rec_q : seg_rec;

  srdc_fifo #(
      .T    (dispatch_t),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (rec_push),
      .data_i (rec_in),
      .full_o (rec_full),
      .pop_i  (rec_pop_i),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .count_o(rec_count)
  );

  assign rec_valid_o    = !rec_empty;
  assign rec_o          = rec_head;

  // Closed segment's status for its slot
  assign raise_o        = seg_close && seg_has_slot_q;
  assign raise_slot_o   = seg_slot_q;
  assign raise_status_o = seg_rec.status;

  // Record places claimed by the equalizer and not yet freed by the reassembly. A claim is made
  // when a stream or an empty sector is committed, some clocks before its record is pushed.
  logic [RecCountW-1:0] claimed_q, claimed_d;
  logic rec_free, room_q;

  assign rec_free  = rec_pop_i && !rec_empty;
  assign claimed_d = claimed_q + RecCountW'(rec_claim_i) - RecCountW'(rec_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      room_q    <= 1'b1;
    end else if (flush_i) begin
      claimed_q <= '0;
      room_q    <= 1'b1;
    end else begin
      claimed_q <= claimed_d;
      room_q    <= 32'(claimed_d) < RecDepth;
    end
  end

  assign rec_room_o = room_q;

  // Overrun flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_o      <= 1'b0;
      obuf_overrun_o <= 1'b0;
    end else if (flush_i) begin
      overrun_o      <= 1'b0;
      obuf_overrun_o <= 1'b0;
    end else begin
      overrun_o      <= seg_close && close_overrun;
      obuf_overrun_o <= ob_overrun_i != '0;
    end
  end

  // Segment streams as the dispatch expects them
  `SRDC_ASSERT(EmptyIsOneBeat,
               beat_empty |-> eq_beat_i.eos && eq_beat_i.last && eq_beat_i.ncol == '0, clk_i,
               rst_ni)
  `SRDC_ASSERT(StreamStartsWithColumns, beat_start |-> eq_beat_i.ncol != '0, clk_i, rst_ni)
  `SRDC_ASSERT(FullBeatsInsideStream,
               beat_data && !eq_beat_i.eos |-> 32'(eq_beat_i.ncol) == ColsPerBeat, clk_i, rst_ni)
  `SRDC_ASSERT(NoStartInsideStream, beat_start |-> !hold_valid_q || hold_eos_q, clk_i, rst_ni)
  `SRDC_ASSERT(NoBeatOutsideStream, beat_data && !beat_start |-> hold_valid_q && !hold_eos_q,
               clk_i, rst_ni)
  `SRDC_ASSERT(NoEmptyInsideStream, beat_empty |-> !hold_valid_q || hold_eos_q, clk_i, rst_ni)
  `SRDC_ASSERT(StreamFitsSegment, hold_valid_q |-> 32'(seg_cols_q) <= SegMaxCols, clk_i, rst_ni)
  `SRDC_ASSERT(WarmupBeforeBody, seg_close |-> seg_first_q || 32'(seg_cols_q) > SegWarmup, clk_i,
               rst_ni)

  // Dispatch and records
  `SRDC_ASSERT(SomeEngineHasRoom, beat_start |-> hdr_full_i != '1, clk_i, rst_ni)
  `SRDC_ASSERT(OneRecordPerClock, !(seg_close && empty_q), clk_i, rst_ni)
  `SRDC_ASSERT(RecordFifoNoOverflow, rec_push |-> !rec_full, clk_i, rst_ni)
  `SRDC_ASSERT(ClaimOnlyWithRoom, rec_claim_i |-> rec_room_o, clk_i, rst_ni)
  `SRDC_ASSERT(RecordsWithinClaims, rec_count <= claimed_q && 32'(claimed_q) <= RecDepth, clk_i,
               rst_ni)
  `SRDC_ASSERT(OneEngineWritten, $onehot0(wr_valid_o), clk_i, rst_ni)

  `SRDC_COVER(CoverMergedEos, beat_merge, clk_i, rst_ni)
  `SRDC_COVER(CoverRecordWait, !rec_room_o, clk_i, rst_ni)
  `SRDC_COVER(CoverOverrunSegment, seg_close && close_overrun, clk_i, rst_ni)

endmodule
