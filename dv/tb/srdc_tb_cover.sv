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
    input logic                 read_gate_i,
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
    input logic                drop_beat_i,

    // Sync deadline and lost pairing
    input logic deadline_i,
    input logic gate_fall_i,
    input logic flush_take_i,
    input logic pair_lost_i,

    // Loop start and carried integrator
    input logic sec_start_i,
    input logic sec_first_i,
    input logic fresh_after_i,
    input logic loop_take_i,
    input logic loop_live_i,
    input logic loop_settled_i,

    // Head-offset estimator windows and decisions
    input logic                           win_close_i,
    input logic                           win_first_i,
    input logic                           win_complete_i,
    input logic                           win_erased_i,
    input logic                           win_drop_i,
    input logic                           dec_done_i,
    input logic                           dec_decide_i,
    input logic                           dec_srtr_i,
    input logic [srdc_est_pkg::BankW-1:0] dec_cur_i,
    input logic [srdc_est_pkg::BankW-1:0] dec_count_i,
    input logic [srdc_est_pkg::BankW-1:0] dec_next_i,
    input logic                           dec_push_i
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

  // Windows of the sector so far, and the records after a sync deadline
  logic [3:0] windows_q;
  logic deadline_seen_q, late_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
      deadline_seen_q <= 1'b0;
      late_record_q <= 1'b0;
    end else begin
      if (win_first_i) begin
        windows_q <= '0;
      end else if (win_close_i && windows_q != '1) begin
        windows_q <= windows_q + 1'b1;
      end
      if (deadline_i && !gate_fall_i && !flush_take_i) begin
        deadline_seen_q <= 1'b1;
      end
      if (stat_push_i) begin
        late_record_q <= deadline_seen_q && stat_rec_i.status[StDescLate];
        if (late_record_q) begin
          deadline_seen_q <= 1'b0;
        end
      end
    end
  end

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

  // Gate falls less than 16 clocks apart with a pairing between, so that the second abort comes
  // before the paired sector's run could start
  logic gate_q, gate_fell, paired_since_fall_q;
  logic [4:0] since_fall_q;

  assign gate_fell = gate_q && !read_gate_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= 1'b1;
      paired_since_fall_q <= 1'b0;
      since_fall_q <= '1;
    end else begin
      gate_q <= read_gate_i;
      if (gate_fell) begin
        paired_since_fall_q <= 1'b0;
        since_fall_q <= '0;
      end else begin
        if (pair_i) begin
          paired_since_fall_q <= 1'b1;
        end
        if (since_fall_q != '1) begin
          since_fall_q <= since_fall_q + 1'b1;
        end
      end
    end
  end

  // Modes and mode changes
  `SRDC_COVER(CoverModeConv, pair_i && queue_head_i.mode == ModeConv, clk_i, rst_ni)
  `SRDC_COVER(CoverModeSrtr, pair_i && queue_head_i.mode == ModeSrtr, clk_i, rst_ni)
  `SRDC_COVER(CoverModeDual, pair_i && queue_head_i.mode == ModeDual, clk_i, rst_ni)
  `SRDC_COVER(CoverModeThree, pair_i && 2'(queue_head_i.mode) == 2'd3, clk_i, rst_ni)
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
  `SRDC_COVER(CoverAbortBeforeRun, gate_fell && paired_since_fall_q && since_fall_q < 5'd15, clk_i,
              rst_ni)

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

  // Sync deadline and lost pairing
  `SRDC_COVER(CoverSyncDeadline, deadline_i && !gate_fall_i && !flush_take_i, clk_i, rst_ni)
  `SRDC_COVER(CoverDeadlineAbandoned,
              stat_push_i && late_record_q && stat_rec_i.status[StAbandoned], clk_i, rst_ni)
  `SRDC_COVER(CoverPairLost, $rose(pair_lost_i), clk_i, rst_ni)
  `SRDC_COVER(CoverPairLostCleared, $fell(pair_lost_i), clk_i, rst_ni)

  // Fresh loop at a gate rise, and the integrator handed to the next sector
  `SRDC_COVER(CoverLoopFreshGateRise, sec_start_i && sec_first_i && !fresh_after_i, clk_i, rst_ni)
  `SRDC_COVER(CoverLoopCarrySettled, loop_take_i && loop_live_i && loop_settled_i, clk_i, rst_ni)
  `SRDC_COVER(CoverLoopCarryShort, loop_take_i && loop_live_i && !loop_settled_i, clk_i, rst_ni)

  // Estimator windows: early, seven-window, erased and cut by a dropped beat
  `SRDC_COVER(CoverWindowEarly,
              win_close_i && win_complete_i && !win_erased_i && !win_drop_i && windows_q < 4'd6,
              clk_i, rst_ni)
  `SRDC_COVER(CoverWindowSeven,
              win_close_i && win_complete_i && !win_erased_i && !win_drop_i && windows_q >= 4'd6,
              clk_i, rst_ni)
  `SRDC_COVER(CoverWindowErased, win_close_i && win_erased_i, clk_i, rst_ni)
  `SRDC_COVER(CoverWindowDropped, win_close_i && win_drop_i, clk_i, rst_ni)

  // Bin decisions in each mode: a move, and a hold by the hysteresis against the count
  `SRDC_COVER(CoverDualBinMove,
              dec_done_i && dec_decide_i && !dec_srtr_i && dec_next_i != dec_cur_i, clk_i, rst_ni)
  `SRDC_COVER(
      CoverDualHysteresisHold,
      dec_done_i && dec_decide_i && !dec_srtr_i && dec_next_i == dec_cur_i && dec_count_i != dec_cur_i,
      clk_i, rst_ni)
  `SRDC_COVER(CoverSrtrBinMove,
              dec_done_i && dec_decide_i && dec_srtr_i && dec_next_i != dec_cur_i, clk_i, rst_ni)
  `SRDC_COVER(
      CoverSrtrHysteresisHold,
      dec_done_i && dec_decide_i && dec_srtr_i && dec_next_i == dec_cur_i && dec_count_i != dec_cur_i,
      clk_i, rst_ni)
  `SRDC_COVER(CoverSrtrBankAuto, dec_done_i && dec_srtr_i && dec_push_i, clk_i, rst_ni)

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
    .read_gate_i    (read_gate_i),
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
    .beat_start_i   (u_detector.u_dispatch.beat_start),
    .pick_i         (u_detector.u_dispatch.pick),
    .seg_close_i    (u_detector.u_dispatch.seg_close),
    .seg_last_i     (u_detector.u_dispatch.seg_rec.last),
    .body_len_i     (u_detector.u_dispatch.seg_rec.body_len),
    .body_cols_i    (u_detector.u_dispatch.body_cols),
    .drop_beat_i    (u_detector.u_out_fifo.drop_beat),
    .deadline_i     (u_sequencer.deadline),
    .gate_fall_i    (u_sequencer.gate_fall),
    .flush_take_i   (u_sequencer.flush_take),
    .pair_lost_i    (pair_lost),
    .sec_start_i    (sec_start),
    .sec_first_i    (sec_first),
    .fresh_after_i  (u_frontend.u_timing.u_ctrl.fresh_q),
    .loop_take_i    (u_frontend.u_timing.u_loop.take_i),
    .loop_live_i    (u_frontend.u_timing.u_loop.live_q),
    .loop_settled_i (u_frontend.u_timing.u_loop.settled_q),
    .win_close_i    (u_offset_est.u_windows.b_close_q),
    .win_first_i    (u_offset_est.u_windows.b_first_q),
    .win_complete_i (u_offset_est.u_windows.b_complete_q),
    .win_erased_i   (u_offset_est.u_windows.b_erased_q),
    .win_drop_i     (u_offset_est.u_windows.b_drop_q),
    .dec_done_i     (u_offset_est.u_dec.done),
    .dec_decide_i   (u_offset_est.u_dec.decide_q),
    .dec_srtr_i     (u_offset_est.u_dec.srtr_q),
    .dec_cur_i      (u_offset_est.u_dec.cur_q),
    .dec_count_i    (u_offset_est.u_dec.count[srdc_est_pkg::BankW-1:0]),
    .dec_next_i     (u_offset_est.u_dec.next_bin),
    .dec_push_i     (u_offset_est.u_dec.push_q)
);
