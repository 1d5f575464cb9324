// Test-plan cover points of the top level, bound into srdc_top
module srdc_tb_cover
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
#(
    parameter int unsigned SegColsW = $clog2(SegMaxCols + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Output port and status records
    input logic                      tvalid_i,
    input logic                      tready_i,
    input logic      [AxisKeepW-1:0] tkeep_i,
    input logic                      tlast_i,
    input logic      [AxisUserW-1:0] tuser_i,
    input logic                      stat_push_i,
    input stat_rec_t                 stat_rec_i,

    // Sequencer
    input logic                 pair_i,
    input logic                 pair_at_start_i,
    input logic                 chain_start_i,
    input desc_t                queue_head_i,
    input logic  [NumSlots-1:0] live_i,
    input logic                 flush_req_i,

    // Shadow table writes
    input logic apb_setup_i,
    input logic refuse_i,
    input logic copy_busy_i,
    input logic swap_pending_i,

    // Sync search
    input logic       sync_any_i,
    input logic       sync_seen_i,
    input logic [1:0] sync_lane_i,

    // Dispatch and segment close
    input logic                beat_start_i,
    input logic [ EngineW-1:0] pick_i,
    input logic                seg_close_i,
    input logic                seg_last_i,
    input logic [BodyLenW-1:0] body_len_i,
    input logic [SegColsW-1:0] body_cols_i,
    input logic                drop_beat_i
);
  `include "srdc_assert.svh"

  logic beat, closing, packet_open_q, first_beat;
  status_t status;
  mode_e   last_mode_q;
  int body_len, tail;
  logic sync_first, rec_flushed;

  assign beat = tvalid_i && tready_i;
  assign closing = beat && tlast_i;
  assign status = tuser_i[AxisUserW-1-:StatusW];
  assign first_beat = !packet_open_q;
  assign sync_first = sync_any_i && !sync_seen_i;
  assign body_len = int'(body_len_i);
  assign tail = int'(body_cols_i) > SegBody ? int'(body_cols_i) - SegBody : 0;
  assign rec_flushed = stat_push_i && stat_rec_i.status[StFlushed];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q <= 1'b0;
      last_mode_q   <= ModeConv;
    end else begin
      if (beat) begin
        packet_open_q <= !tlast_i;
      end
      if (pair_i) begin
        last_mode_q <= queue_head_i.mode;
      end
    end
  end

  // Modes and mode changes
  `SRDC_COVER(CoverModeConv, pair_i && queue_head_i.mode == ModeConv, clk_i, rst_ni)
  `SRDC_COVER(CoverModeSrtr, pair_i && queue_head_i.mode == ModeSrtr, clk_i, rst_ni)
  `SRDC_COVER(CoverModeDual, pair_i && queue_head_i.mode == ModeDual, clk_i, rst_ni)
  `SRDC_COVER(CoverModeChangeBackToBack,
              chain_start_i && pair_at_start_i && queue_head_i.mode != last_mode_q, clk_i, rst_ni)

  // Status bits on a closing beat. A FLUSHED sector has no packet, so its bit is seen on the record.
  `SRDC_COVER(CoverCloseSyncMiss, closing && status[StSyncMiss], clk_i, rst_ni)
  `SRDC_COVER(CoverCloseDescLate, closing && status[StDescLate], clk_i, rst_ni)
  `SRDC_COVER(CoverCloseTruncated, closing && status[StTruncated], clk_i, rst_ni)
  `SRDC_COVER(CoverCloseOverflow, closing && status[StOverflow], clk_i, rst_ni)
  `SRDC_COVER(CoverCloseOverrun, closing && status[StOverrun], clk_i, rst_ni)
  `SRDC_COVER(CoverRecordFlushed, rec_flushed, clk_i, rst_ni)
  `SRDC_COVER(CoverCloseNoSlot, closing && status[StNoSlot], clk_i, rst_ni)
  `SRDC_COVER(CoverCloseAbandoned, closing && status[StAbandoned], clk_i, rst_ni)

  // Empty sectors by cause
  `SRDC_COVER(CoverEmptySyncMiss, closing && first_beat && tkeep_i == '0 && status[StSyncMiss],
              clk_i, rst_ni)
  `SRDC_COVER(CoverEmptyDescLate, closing && first_beat && tkeep_i == '0 && status[StDescLate],
              clk_i, rst_ni)
  `SRDC_COVER(CoverEmptyTruncated, closing && first_beat && tkeep_i == '0 && status[StTruncated],
              clk_i, rst_ni)
  `SRDC_COVER(CoverEmptyNoSlot, closing && first_beat && tkeep_i == '0 && status[StNoSlot], clk_i,
              rst_ni)
  `SRDC_COVER(CoverEmptyAbandoned, closing && first_beat && tkeep_i == '0 && status[StAbandoned],
              clk_i, rst_ni)

  // Output overflow and datapath resets
  `SRDC_COVER(CoverOutputOverflow, drop_beat_i, clk_i, rst_ni)
  `SRDC_COVER(CoverResetPacketOpen, $rose(flush_req_i) && packet_open_q, clk_i, rst_ni)
  `SRDC_COVER(CoverResetNoPacket, $rose(flush_req_i) && !packet_open_q, clk_i, rst_ni)

  // Slots and tables
  `SRDC_COVER(CoverAllSlotsLive, live_i == '1, clk_i, rst_ni)
  `SRDC_COVER(CoverShadowRefusedBusy, apb_setup_i && refuse_i && copy_busy_i, clk_i, rst_ni)
  `SRDC_COVER(CoverShadowRefusedPending, apb_setup_i && refuse_i && swap_pending_i, clk_i, rst_ni)

  // Sync mark at each sample position of a clock
  `SRDC_COVER(CoverSyncLane0, sync_first && sync_lane_i == 2'd0, clk_i, rst_ni)
  `SRDC_COVER(CoverSyncLane1, sync_first && sync_lane_i == 2'd1, clk_i, rst_ni)
  `SRDC_COVER(CoverSyncLane2, sync_first && sync_lane_i == 2'd2, clk_i, rst_ni)
  `SRDC_COVER(CoverSyncLane3, sync_first && sync_lane_i == 2'd3, clk_i, rst_ni)

  // Each engine taking a segment
  `SRDC_COVER(CoverEngine0, beat_start_i && pick_i == 2'd0, clk_i, rst_ni)
  `SRDC_COVER(CoverEngine1, beat_start_i && pick_i == 2'd1, clk_i, rst_ni)
  `SRDC_COVER(CoverEngine2, beat_start_i && pick_i == 2'd2, clk_i, rst_ni)
  `SRDC_COVER(CoverEngine3, beat_start_i && pick_i == 2'd3, clk_i, rst_ni)

  // Segment length classes of the lengths test, on the last segment's body and on cut tails
  `SRDC_COVER(CoverLastBodyOne, seg_close_i && seg_last_i && body_len == 1, clk_i, rst_ni)
  `SRDC_COVER(CoverLastBodyShort,
              seg_close_i && seg_last_i && body_len > 1 && body_len < BlockLen - 1, clk_i, rst_ni)
  `SRDC_COVER(CoverLastBodyBlockLess, seg_close_i && seg_last_i && body_len == BlockLen - 1, clk_i,
              rst_ni)
  `SRDC_COVER(CoverLastBodyBlock, seg_close_i && seg_last_i && body_len == BlockLen, clk_i, rst_ni)
  `SRDC_COVER(CoverLastBodyBlockMore, seg_close_i && seg_last_i && body_len == BlockLen + 1, clk_i,
              rst_ni)
  `SRDC_COVER(CoverLastBodyLong,
              seg_close_i && seg_last_i && body_len > BlockLen + 1 && body_len < SegBody, clk_i,
              rst_ni)
  `SRDC_COVER(CoverLastBodyFull, seg_close_i && seg_last_i && body_len == SegBody, clk_i, rst_ni)
  `SRDC_COVER(CoverTailCut, seg_close_i && !seg_last_i && tail > 0 && tail < SegTail, clk_i, rst_ni)
  `SRDC_COVER(CoverTailFull, seg_close_i && !seg_last_i && tail == SegTail, clk_i, rst_ni)

endmodule

bind srdc_top srdc_tb_cover u_plan_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tvalid_i       (m_axis_tvalid_o),
    .tready_i       (m_axis_tready_i),
    .tkeep_i        (m_axis_tkeep_o),
    .tlast_i        (m_axis_tlast_o),
    .tuser_i        (m_axis_tuser_o),
    .stat_push_i    (stat_push),
    .stat_rec_i     (stat_rec),
    .pair_i         (u_sequencer.pair),
    .pair_at_start_i(u_sequencer.pair_at_start),
    .chain_start_i  (u_sequencer.chain_start),
    .queue_head_i   (u_sequencer.queue_head),
    .live_i         (u_sequencer.live_q),
    .flush_req_i    (flush_req),
    .apb_setup_i    (u_regs.setup),
    .refuse_i       (u_regs.refuse),
    .copy_busy_i    (copy_busy),
    .swap_pending_i (swap_req),
    .sync_any_i     (u_frontend.u_timing.u_sync.any_match),
    .sync_seen_i    (u_frontend.u_timing.u_sync.seen),
    .sync_lane_i    (u_frontend.u_timing.u_sync.lane),
    .beat_start_i   (u_detector.beat_start),
    .pick_i         (u_detector.pick),
    .seg_close_i    (u_detector.seg_close),
    .seg_last_i     (u_detector.seg_rec.last),
    .body_len_i     (u_detector.seg_rec.body_len),
    .body_cols_i    (u_detector.body_cols),
    .drop_beat_i    (u_detector.u_out_fifo.drop_beat)
);
