// Sector sequencer: pairs every sector on the media with one descriptor, in order.
// A sector starts at a rise of the read gate or, inside a read, at the end of the previous
// sector, and gets one of eight context slots that travels with its data until the closing
// beat leaves. Descriptors that lost their sector (late or abandoned reads) are retired through
// the front end as empty packets, and a datapath reset reports every sector in flight as FLUSHED.
// The descriptor port only takes a descriptor that has a tracking place reserved, so at most
// MaxInFlight sectors are ever paired and unreported, whatever the output does.
module srdc_sequencer
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  read_gate_i,
    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    input  fe_cfg_t  cfg_fe_i,
    input  det_cfg_t cfg_det_i,
    input  logic     bank_active_i,
    input  logic     swap_req_i,
    output logic     swap_take_o,
    output logic     copy_busy_o,
    input  logic     dp_reset_i,
    output logic     flush_busy_o,
    output logic     flush_done_o,
    output logic     pair_lost_o,

    output ctx_t [NumSlots-1:0] ctx_o,
    output logic                flush_o,

    output logic         flush_req_o,
    input  logic         flush_ack_i,
    input  logic         sector_done_i,
    input  sector_done_t sector_done_info_i,

    output logic                sec_start_o,
    output logic                sec_first_o,
    output logic                sec_has_slot_o,
    output logic    [SlotW-1:0] sec_slot_o,
    output logic    [ TagW-1:0] sec_tag_o,
    output status_t             sec_status_o,
    output logic                sec_ctx_valid_o,
    output ctx_t                sec_ctx_o,
    output logic                sec_abort_o,
    input  logic                sec_end_i,

    output logic               retire_valid_o,
    input  logic               retire_ready_i,
    output logic    [TagW-1:0] retire_tag_o,
    output status_t            retire_status_o,

    input logic                  erase_inc_i,
    input logic [     SlotW-1:0] erase_slot_i,
    input logic [EraseColsW-1:0] erase_cols_i,
    input logic                  slip_i,
    input logic [     SlotW-1:0] slip_slot_i,
    input logic                  sync_i,
    input logic                  sync_found_i,
    input logic [     SlotW-1:0] sync_slot_i,
    input logic                  bin_i,
    input logic [     SlotW-1:0] bin_slot_i,
    input logic [      BinW-1:0] bin_value_i,

    output logic      stat_push_o,
    output stat_rec_t stat_rec_o
);
  `include "srdc_assert.svh"

  localparam int unsigned QueueCountW = $clog2(DescQueueDepth + 1);
  localparam int unsigned DeadlineW = 15;

  // Descriptor queue
  logic desc_push, desc_pop;
  logic queue_full, queue_empty;
  desc_t queue_head;
  logic [QueueCountW-1:0] queue_count, queue_count_d;
  logic ready_d, ready_q;

  assign desc_push = desc_valid_i && desc_ready_o;
  assign desc_ready_o = ready_q;

  srdc_fifo #(
      .T(desc_t),
      .Depth(DescQueueDepth)
  ) u_desc_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (desc_push),
      .data_i (desc_i),
      .full_o (queue_full),
      .pop_i  (desc_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // Sector and read state
  flush_state_e fl_state_d, fl_state_q;
  logic gate_q;
  logic cur_active_d, cur_active_q;
  logic cur_wait_d, cur_wait_q;
  logic cur_first_d, cur_first_q;
  logic [DeadlineW-1:0] deadline_left_d, deadline_left_q;
  logic cur_has_slot_d, cur_has_slot_q;
  logic [SlotW-1:0] cur_slot_d, cur_slot_q;
  logic cur_copy_d, cur_copy_q;
  logic chain_d, chain_q;
  logic ctx_valid_d, ctx_valid_q;
  logic [TagW-1:0] cur_tag_d, cur_tag_q;
  status_t cur_status_d, cur_status_q;
  ctx_t cur_ctx_d, cur_ctx_q;
  logic read_open_d, read_open_q;
  logic abandon_d, abandon_q;
  logic [LateCountW-1:0] late_d, late_q;
  logic lost_d, lost_q, lost_at_write_q;
  logic [QueueCountW-1:0] stale_d, stale_q;
  logic start_q, abort_q;

  // Context slots
  logic [NumSlots-1:0] live_d, live_q;
  ctx_t [NumSlots-1:0] ctx_d, ctx_q;
  logic has_free;
  logic [SlotW-1:0] free_slot;
  logic start_copy;

  // Sectors awaiting their packet
  logic track_push, track_pop, track_full, track_empty;
  sector_track_t track_in, track_head;
  logic [TrackCountW-1:0] track_count, track_count_d;
  logic [TrackCountW-1:0] drain_left_d, drain_left_q;

  // Events of this clock
  logic gate_rise, gate_fall;
  logic flush_take, starts_ok, end_now;
  logic chain_start, start, abort, kill_wait;
  logic deadline, late_event;
  logic [DeadlineW-1:0] deadline_start;
  logic retire_pending, head_free;
  logic retire_fire, pair_at_start, pair_late, pair;
  logic drain_pop, lost_reset;
  logic stat_push_d, stat_push_q;
  stat_rec_t stat_rec_d, stat_rec_q;
  sector_cnt_t [NumSlots-1:0] slot_cnt;

  assign gate_rise = read_gate_i && !gate_q;
  assign gate_fall = !read_gate_i && gate_q;
  assign flush_take = (fl_state_q == FlRequest) && flush_ack_i;
  assign starts_ok = (fl_state_q != FlRequest) && !lost_q;
  assign end_now = sec_end_i && cur_active_q;

  // Only a reset whose write found the pairing already lost restores it. The register write
  // comes a clock before dp_reset_i, and software that read PAIR_LOST low then still owes its
  // late descriptors.
  assign lost_reset = (fl_state_q == FlIdle) && dp_reset_i && lost_at_write_q;

  // A sector still waiting for its descriptor in the last clock of its sync window is late, so
  // its extent never depends on when a descriptor pairs
  assign deadline_start = DeadlineW'((17'(cfg_fe_i.sync_win_start) + 17'(cfg_fe_i.sync_win_len)
                                      - 17'd1) >> 2);
  assign deadline = cur_active_q && cur_wait_q && (deadline_left_q == '0);

  assign chain_start = starts_ok && end_now && chain_q && read_gate_i;
  assign start = (starts_ok && gate_rise) || chain_start;
  assign abort = cur_active_q && !flush_take && ((gate_fall && !sec_end_i) || deadline);
  assign kill_wait = cur_active_q && cur_wait_q && (gate_fall || flush_take || deadline);
  assign late_event = kill_wait || (gate_rise && !starts_ok && !lost_q);

  // Late and abandoned descriptors leave before anything can pair with the queue head. With the
  // pairing lost, every descriptor is retired, and so is every one taken before the reset that
  // restores it.
  assign retire_pending = abandon_q || (late_q != '0) || lost_q || (stale_q != '0);
  assign head_free = !queue_empty && !retire_pending;
  assign retire_valid_o = retire_pending && !queue_empty && (fl_state_q == FlIdle);
  assign retire_tag_o = queue_head.tag;
  assign retire_status_o = abandon_q ? status_t'(1 << StAbandoned) : status_t'(1 << StDescLate);
  assign retire_fire = retire_valid_o && retire_ready_i;

  assign pair_at_start = start && head_free;
  assign pair_late = cur_active_q && cur_wait_q && head_free && !gate_fall && !flush_take
                   && !deadline;
  assign pair = pair_at_start || pair_late;
  assign desc_pop = retire_fire || pair;

  // Lowest free slot
  always_comb begin
    has_free  = 1'b0;
    free_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!live_q[s]) begin
        has_free  = 1'b1;
        free_slot = SlotW'(s);
      end
    end
  end

  assign start_copy  = swap_req_i ? !bank_active_i : bank_active_i;
  assign swap_take_o = start && swap_req_i;

  always_comb begin
    copy_busy_o = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (live_q[s] && ctx_q[s].table_copy != bank_active_i) begin
        copy_busy_o = 1'b1;
      end
    end
  end

  // Current sector
  always_comb begin
    cur_active_d = cur_active_q;
    cur_wait_d = cur_wait_q;
    cur_first_d = cur_first_q;
    deadline_left_d = deadline_left_q;
    cur_has_slot_d = cur_has_slot_q;
    cur_slot_d = cur_slot_q;
    cur_copy_d = cur_copy_q;
    chain_d = chain_q;
    ctx_valid_d = ctx_valid_q;
    cur_tag_d = cur_tag_q;
    cur_status_d = cur_status_q;
    cur_ctx_d = cur_ctx_q;

    if (flush_take) begin
      cur_active_d = 1'b0;
      cur_wait_d   = 1'b0;
      ctx_valid_d  = 1'b0;
    end else if (start) begin
      cur_active_d = 1'b1;
      cur_first_d = !chain_start;
      deadline_left_d = deadline_start;
      cur_has_slot_d = has_free;
      cur_slot_d = free_slot;
      cur_copy_d = start_copy;
      cur_status_d = has_free ? '0 : status_t'(1 << StNoSlot);
      cur_wait_d = !head_free;
      ctx_valid_d = head_free;
      chain_d = head_free ? !queue_head.last : 1'b1;
      cur_tag_d = head_free ? queue_head.tag : '0;
      cur_ctx_d = '{desc: queue_head, table_copy: start_copy, fe: cfg_fe_i, det: cfg_det_i};
    end else if (end_now || (gate_fall && cur_active_q) || deadline) begin
      cur_active_d = 1'b0;
      cur_wait_d   = 1'b0;
      ctx_valid_d  = 1'b0;
    end else if (pair_late) begin
      cur_wait_d = 1'b0;
      ctx_valid_d = 1'b1;
      chain_d = !queue_head.last;
      cur_tag_d = queue_head.tag;
      cur_ctx_d = '{desc: queue_head, table_copy: cur_copy_q, fe: cfg_fe_i, det: cfg_det_i};
    end else if (cur_wait_q && deadline_left_q != '0) begin
      deadline_left_d = deadline_left_q - 1'b1;
    end
  end

  // Reads, late sectors and abandoned descriptors
  always_comb begin
    read_open_d = read_open_q;
    abandon_d = abandon_q;
    late_d = late_q;
    lost_d = lost_q;
    stale_d = stale_q;

    if (pair || retire_fire) begin
      read_open_d = !queue_head.last;
    end

    // Retiring a descriptor that is not its read's last leaves the rest of that read abandoned.
    // The rest of a read taken before the reset that ended given-up pairing is never offered, so
    // that read ends with its last queued descriptor.
    if (retire_fire) begin
      abandon_d = !queue_head.last;
      if (stale_q != '0) begin
        stale_d = stale_q - 1'b1;
        if (stale_q == QueueCountW'(1)) begin
          abandon_d   = 1'b0;
          read_open_d = 1'b0;
        end
      end else if (!abandon_q && late_q != '0) begin
        late_d = late_d - 1'b1;
      end
    end

    // A read whose waiting sector is ended (deadline, gate fall or flush) ends there, and the
    // late descriptor's own retire abandons the rest, so a later gate fall or flush must not. A
    // gate fall or flush abandons the read left open after this clock's pairing and retire, so a
    // read whose last descriptor retires in the same clock abandons nothing.
    if (kill_wait) begin
      read_open_d = 1'b0;
    end
    if (!kill_wait && (gate_fall || flush_take)) begin
      abandon_d = abandon_d || read_open_d;
    end

    // A read whose gate rises while a flush is requested never gets its sector, so its
    // descriptor is retired as late rather than left to pair with the next read. A late sector
    // that can't be counted would shift every later pairing, so pairing stops instead.
    if (late_event) begin
      if (late_d == '1) begin
        lost_d = 1'b1;
      end else begin
        late_d = late_d + 1'b1;
      end
    end

    // The pairing comes back as the flush is requested, not when it completes, because a flush
    // can wait behind a stalled output for any time, and a read that starts meanwhile must be
    // counted as owed. The descriptors still queued are retired first, and with none the next
    // descriptor starts a read.
    if (lost_reset) begin
      late_d  = '0;
      lost_d  = 1'b0;
      stale_d = queue_count_d;
      if (queue_count_d == '0) begin
        abandon_d   = 1'b0;
        read_open_d = 1'b0;
      end
    end
  end

  // Slots
  always_comb begin
    live_d = live_q;
    ctx_d  = ctx_q;

    if (sector_done_i && sector_done_info_i.has_slot) begin
      live_d[sector_done_info_i.slot] = 1'b0;
    end
    if (kill_wait && cur_has_slot_q) begin
      live_d[cur_slot_q] = 1'b0;
    end

    if (start && has_free) begin
      live_d[free_slot] = 1'b1;
      ctx_d[free_slot].table_copy = start_copy;
      if (pair_at_start) begin
        ctx_d[free_slot] = '{
            desc: queue_head,
            table_copy: start_copy,
            fe: cfg_fe_i,
            det: cfg_det_i
        };
      end
    end
    if (pair_late && cur_has_slot_q) begin
      ctx_d[cur_slot_q] = '{
          desc: queue_head,
          table_copy: cur_copy_q,
          fe: cfg_fe_i,
          det: cfg_det_i
      };
    end

    if (flush_take) begin
      live_d = '0;
    end
  end

  // Datapath reset
  always_comb begin
    fl_state_d   = fl_state_q;
    drain_left_d = drain_left_q;
    drain_pop    = 1'b0;
    flush_done_o = 1'b0;
    unique case (fl_state_q)
      FlIdle: begin
        if (dp_reset_i) begin
          fl_state_d = FlRequest;
        end
      end
      FlRequest: begin
        if (flush_ack_i) begin
          fl_state_d   = FlPulse;
          drain_left_d = track_count_d;
        end
      end
      FlPulse: begin
        fl_state_d = FlDrain;
      end
      FlDrain: begin
        if (drain_left_q == '0) begin
          fl_state_d   = FlIdle;
          flush_done_o = 1'b1;
        end else begin
          drain_pop = 1'b1;
          drain_left_d = drain_left_q - 1'b1;
        end
      end
      default: fl_state_d = FlIdle;
    endcase
  end

  assign flush_busy_o = (fl_state_q != FlIdle);
  assign flush_req_o = (fl_state_q == FlRequest);
  assign flush_o = (fl_state_q == FlPulse);

  // Every queued descriptor will take one tracking place, by pairing or by retiring, so the
  // port closes once the queue and the tracked sectors together fill the tracking FIFO
  assign ready_d = (fl_state_d == FlIdle || fl_state_d == FlDrain)
                 && (queue_count_d < QueueCountW'(DescQueueDepth))
                 && (32'(track_count_d) + 32'(queue_count_d) < TrackDepth);
  assign queue_count_d = queue_count + QueueCountW'(desc_push) - QueueCountW'(desc_pop);
  assign track_count_d = track_count + TrackCountW'(track_push) - TrackCountW'(track_pop);

  // Sectors in flight, in pairing order
  always_comb begin
    track_in = '{
        has_slot: cur_has_slot_q,
        slot: cur_slot_q,
        tag: queue_head.tag,
        status: cur_status_q
    };
    if (retire_fire) begin
      track_in = '{has_slot: 1'b0, slot: '0, tag: queue_head.tag, status: retire_status_o};
    end else if (pair_at_start) begin
      track_in = '{
          has_slot: has_free,
          slot: free_slot,
          tag: queue_head.tag,
          status: has_free ? '0 : status_t'(1 << StNoSlot)
      };
    end
  end

  assign track_push = pair || retire_fire;
  assign track_pop  = (sector_done_i || drain_pop) && !track_empty;

  srdc_fifo #(
      .T(sector_track_t),
      .Depth(TrackDepth)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (track_push),
      .data_i (track_in),
      .full_o (track_full),
      .pop_i  (track_pop),
      .data_o (track_head),
      .empty_o(track_empty),
      .count_o(track_count)
  );

  // Per-sector counters
  srdc_sector_counters u_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(start && has_free),
      .clear_slot_i(free_slot),
      .live_i(live_q),
      .flush_pending_i(flush_req_o || flush_o),
      .erase_inc_i(erase_inc_i),
      .erase_slot_i(erase_slot_i),
      .erase_cols_i(erase_cols_i),
      .slip_i(slip_i),
      .slip_slot_i(slip_slot_i),
      .sync_i(sync_i),
      .sync_found_i(sync_found_i),
      .sync_slot_i(sync_slot_i),
      .bin_i(bin_i),
      .bin_slot_i(bin_slot_i),
      .bin_value_i(bin_value_i),
      .cnt_o(slot_cnt)
  );

  // Status records
  always_comb begin
    stat_push_d = 1'b0;
    stat_rec_d  = '0;
    if (sector_done_i) begin
      stat_push_d = 1'b1;
      stat_rec_d.tag = sector_done_info_i.tag;
      stat_rec_d.status = sector_done_info_i.status;
      stat_rec_d.columns = sector_done_info_i.columns;
      if (sector_done_info_i.has_slot) begin
        stat_rec_d.cnt = slot_cnt[sector_done_info_i.slot];
      end
    end else if (drain_pop && !track_empty) begin
      stat_push_d = 1'b1;
      stat_rec_d.tag = track_head.tag;
      stat_rec_d.status = track_head.status | status_t'(1 << StFlushed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_state_q <= FlIdle;
      ready_q <= 1'b0;
      gate_q <= 1'b1;
      cur_active_q <= 1'b0;
      cur_wait_q <= 1'b0;
      cur_first_q <= 1'b0;
      deadline_left_q <= '0;
      cur_has_slot_q <= 1'b0;
      cur_slot_q <= '0;
      cur_copy_q <= 1'b0;
      chain_q <= 1'b0;
      ctx_valid_q <= 1'b0;
      cur_tag_q <= '0;
      cur_status_q <= '0;
      cur_ctx_q <= '0;
      read_open_q <= 1'b0;
      abandon_q <= 1'b0;
      late_q <= '0;
      lost_q <= 1'b0;
      lost_at_write_q <= 1'b0;
      stale_q <= '0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
      live_q <= '0;
      ctx_q <= '0;
      drain_left_q <= '0;
      stat_push_q <= 1'b0;
      stat_rec_q <= '0;
    end else begin
      fl_state_q <= fl_state_d;
      ready_q <= ready_d;
      gate_q <= read_gate_i;
      cur_active_q <= cur_active_d;
      cur_wait_q <= cur_wait_d;
      cur_first_q <= cur_first_d;
      deadline_left_q <= deadline_left_d;
      cur_has_slot_q <= cur_has_slot_d;
      cur_slot_q <= cur_slot_d;
      cur_copy_q <= cur_copy_d;
      chain_q <= chain_d;
      ctx_valid_q <= ctx_valid_d;
      cur_tag_q <= cur_tag_d;
      cur_status_q <= cur_status_d;
      cur_ctx_q <= cur_ctx_d;
      read_open_q <= read_open_d;
      abandon_q <= abandon_d;
      late_q <= late_d;
      lost_q <= lost_d;
      lost_at_write_q <= lost_q;
      stale_q <= stale_d;
      start_q <= start;
      abort_q <= abort;
      live_q <= live_d;
      ctx_q <= ctx_d;
      drain_left_q <= drain_left_d;
      stat_push_q <= stat_push_d;
      stat_rec_q <= stat_rec_d;
    end
  end

  assign ctx_o = ctx_q;
  assign sec_start_o = start_q;
  assign sec_first_o = cur_first_q;
  assign pair_lost_o = lost_q;
  assign sec_abort_o = abort_q;
  assign sec_has_slot_o = cur_has_slot_q;
  assign sec_slot_o = cur_slot_q;
  assign sec_tag_o = cur_tag_q;
  assign sec_status_o = cur_status_q;
  assign sec_ctx_valid_o = ctx_valid_q;
  assign sec_ctx_o = cur_ctx_q;
  assign stat_push_o = stat_push_q;
  assign stat_rec_o = stat_rec_q;

  // Handshakes
  `SRDC_ASSERT(NoPushWhenQueueFull, desc_push |-> !queue_full, clk_i, rst_ni)
  `SRDC_ASSERT(ReadyLowInFlush, flush_req_o || flush_o |-> !desc_ready_o, clk_i, rst_ni)
  `SRDC_ASSERT(RetireHeld,
               retire_valid_o && !retire_ready_i && !dp_reset_i |=> retire_valid_o && $stable
               (retire_tag_o) && $stable(retire_status_o), clk_i, rst_ni)
  `SRDC_ASSERT(AckOnlyWhenAsked, flush_ack_i |-> flush_req_o, clk_i, rst_ni)
  `SRDC_ASSERT(AckWithoutDone, flush_ack_i |-> !sector_done_i, clk_i, rst_ni)

  // Sector framing
  `SRDC_ASSERT(EndNeedsContext, end_now |-> !cur_wait_q, clk_i, rst_ni)
  `SRDC_ASSERT(RiseNotInSector, gate_rise && starts_ok |-> !cur_active_q, clk_i, rst_ni)
  `SRDC_ASSERT(PairOnce, !(pair && retire_fire), clk_i, rst_ni)
  `SRDC_ASSERT(LateCountNoWrap, late_event && late_q == '1 |-> late_d == '1, clk_i, rst_ni)
  `SRDC_ASSERT(NoSectorWhileLost, lost_q |-> !start && !cur_active_q, clk_i, rst_ni)
  `SRDC_ASSERT(
      LostEndsAtRequest,
      lost_reset |=> !lost_q && late_q == '0 && (stale_q != '0 || (!abandon_q && !read_open_q)),
      clk_i, rst_ni)
  `SRDC_ASSERT(LostStaysOnLateWrite,
               fl_state_q == FlIdle && dp_reset_i && lost_q && !lost_at_write_q |=> lost_q, clk_i,
               rst_ni)
  `SRDC_ASSERT(StaleQueued, stale_q <= queue_count, clk_i, rst_ni)
  `SRDC_ASSERT(StaleEndsRead,
               retire_fire && stale_q == QueueCountW'(1) |=> !abandon_q && !read_open_q, clk_i,
               rst_ni)
  `SRDC_ASSERT(RiseInFlushOwed, gate_rise && fl_state_q == FlRequest && !lost_q |-> late_event,
               clk_i, rst_ni)
  `SRDC_ASSERT(PairInDeadline, pair_late |-> deadline_left_q != '0, clk_i, rst_ni)
  `SRDC_COVER(CoverDeadline, deadline && !gate_fall && !flush_take, clk_i, rst_ni)
  `SRDC_COVER(CoverPairLost, lost_d && !lost_q, clk_i, rst_ni)

  // Slots and reports
  `SRDC_ASSERT(DoneFreesLiveSlot,
               sector_done_i && sector_done_info_i.has_slot |-> live_q[sector_done_info_i.slot],
               clk_i, rst_ni)
  `SRDC_ASSERT(
      DoneInOrder,
      sector_done_i |-> !track_empty && track_head.tag == sector_done_info_i.tag && track_head.has_slot == sector_done_info_i.has_slot && (!track_head.has_slot || track_head.slot == sector_done_info_i.slot),
      clk_i, rst_ni)
  `SRDC_ASSERT(NoDoneAfterFlush, fl_state_q == FlPulse || drain_pop |-> !sector_done_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(TrackNeverFull, track_push |-> !track_full, clk_i, rst_ni)
  `SRDC_ASSERT(TrackPlaceReserved, 32'(track_count) + 32'(queue_count) <= TrackDepth, clk_i, rst_ni)
  `SRDC_ASSERT(StartsOneAtATime, start |-> !cur_active_q || end_now, clk_i, rst_ni)

endmodule
