// Context slot ownership in srdc_sequencer
module srdc_sequencer_formal
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          read_gate_i,
    input logic                          desc_valid_i,
    input desc_t                         desc_i,
    input fe_cfg_t                       cfg_fe_i,
    input det_cfg_t                      cfg_det_i,
    input logic                          bank_active_i,
    input logic                          swap_req_i,
    input logic                          dp_reset_i,
    input logic                          flush_ack_i,
    input logic                          sector_done_i,
    input sector_done_t                  sector_done_info_i,
    input logic                          sec_end_i,
    input logic                          retire_ready_i,
    input logic                          erase_inc_i,
    input logic         [     SlotW-1:0] erase_slot_i,
    input logic         [EraseColsW-1:0] erase_cols_i,
    input logic                          slip_i,
    input logic         [     SlotW-1:0] slip_slot_i,
    input logic                          sync_i,
    input logic                          sync_found_i,
    input logic         [     SlotW-1:0] sync_slot_i,
    input logic                          bin_i,
    input logic         [     SlotW-1:0] bin_slot_i,
    input logic         [      BinW-1:0] bin_value_i,
    // Slot whose records the proof follows
    input logic         [     SlotW-1:0] watch_slot_i
);
  `include "srdc_formal.svh"

  logic desc_ready;
  logic swap_take;
  logic copy_busy;
  logic flush_busy;
  logic flush_done;
  logic pair_lost;
  ctx_t [NumSlots-1:0] ctx;
  logic flush;
  logic flush_req;
  logic sec_start;
  logic sec_first;
  logic sec_has_slot;
  logic [SlotW-1:0] sec_slot;
  logic [TagW-1:0] sec_tag;
  status_t sec_status;
  logic sec_ctx_valid;
  ctx_t sec_ctx;
  logic sec_abort;
  logic retire_valid;
  logic [TagW-1:0] retire_tag;
  status_t retire_status;
  logic stat_push;
  stat_rec_t stat_rec;

  srdc_sequencer u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_gate_i       (read_gate_i),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready),
      .desc_i            (desc_i),
      .cfg_fe_i          (cfg_fe_i),
      .cfg_det_i         (cfg_det_i),
      .bank_active_i     (bank_active_i),
      .swap_req_i        (swap_req_i),
      .swap_take_o       (swap_take),
      .copy_busy_o       (copy_busy),
      .dp_reset_i        (dp_reset_i),
      .flush_busy_o      (flush_busy),
      .flush_done_o      (flush_done),
      .pair_lost_o       (pair_lost),
      .ctx_o             (ctx),
      .flush_o           (flush),
      .flush_req_o       (flush_req),
      .flush_ack_i       (flush_ack_i),
      .sector_done_i     (sector_done_i),
      .sector_done_info_i(sector_done_info_i),
      .sec_start_o       (sec_start),
      .sec_first_o       (sec_first),
      .sec_has_slot_o    (sec_has_slot),
      .sec_slot_o        (sec_slot),
      .sec_tag_o         (sec_tag),
      .sec_status_o      (sec_status),
      .sec_ctx_valid_o   (sec_ctx_valid),
      .sec_ctx_o         (sec_ctx),
      .sec_abort_o       (sec_abort),
      .sec_end_i         (sec_end_i),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready_i),
      .retire_tag_o      (retire_tag),
      .retire_status_o   (retire_status),
      .erase_inc_i       (erase_inc_i),
      .erase_slot_i      (erase_slot_i),
      .erase_cols_i      (erase_cols_i),
      .slip_i            (slip_i),
      .slip_slot_i       (slip_slot_i),
      .sync_i            (sync_i),
      .sync_found_i      (sync_found_i),
      .sync_slot_i       (sync_slot_i),
      .bin_i             (bin_i),
      .bin_slot_i        (bin_slot_i),
      .bin_value_i       (bin_value_i),
      .stat_push_o       (stat_push),
      .stat_rec_o        (stat_rec)
  );

  `FORMAL_START(clk_i, rst_ni)

  // What the datapath promises
  // A sector is reported done in pairing order, never during the flush pulse or the drain of a
  // datapath reset, and never in the clock of the flush acknowledge. The front end ends a sector
  // only once its context has arrived.
  logic done_matches_head;
  sector_track_t head;

  assign head = u_seq.track_head;
  assign done_matches_head = !u_seq.track_empty && head.tag == sector_done_info_i.tag &&
      head.has_slot == sector_done_info_i.has_slot &&
      (!head.has_slot || head.slot == sector_done_info_i.slot);

  // The control run drops the first promise, and a slot must then be freed that nobody holds
`ifndef CONTROL
  `FORMAL_ASSUME(DoneInOrder, !sector_done_i || done_matches_head, clk_i, rst_ni)
`endif
  `FORMAL_ASSUME(NoDoneAfterFlush, !sector_done_i || !(flush || u_seq.drain_pop), clk_i, rst_ni)
  `FORMAL_ASSUME(AckOnlyWhenAsked, !flush_ack_i || flush_req, clk_i, rst_ni)
  `FORMAL_ASSUME(AckWithoutDone, !(flush_ack_i && sector_done_i), clk_i, rst_ni)
  `FORMAL_ASSUME(EndNeedsContext, !(sec_end_i && u_seq.cur_active_q && u_seq.cur_wait_q), clk_i,
                 rst_ni)

  // Tracking places
  // Every queued descriptor holds a tracking place and the port is open only while one is left,
  // so a pair or a retire always finds room in the tracking FIFO.
  logic [31:0] places_taken;

  assign places_taken = 32'(u_seq.track_count) + 32'(u_seq.queue_count);

`ifndef CONTROL_TRACK
  `FORMAL_ASSERT(PlacesReserved, places_taken <= TrackDepth, clk_i, rst_ni)
`else
  // Control run: the tracking FIFO can fill, so this must fail. Filling it takes 33 clocks, so
  // we hold the inputs that play no part at zero to keep the run short.
  `FORMAL_ASSERT(PlacesReserved, places_taken < TrackDepth, clk_i, rst_ni)
  `FORMAL_ASSUME(
      QuietInputs,
      desc_i == '0 && cfg_fe_i == '0 && cfg_det_i == '0 && !swap_req_i && !dp_reset_i && !flush_ack_i && !sector_done_i && !erase_inc_i && !slip_i && !sync_i && !bin_i,
      clk_i, rst_ni)
`endif
  `FORMAL_ASSERT(PortOpenWithPlace, !u_seq.ready_q || places_taken < TrackDepth, clk_i, rst_ni)
  `FORMAL_ASSERT(QueueLevelInRange, 32'(u_seq.queue_count) <= DescQueueDepth, clk_i, rst_ni)
  `FORMAL_ASSERT(TrackNeverFull, !(u_seq.track_push && u_seq.track_full), clk_i, rst_ni)

  // Sectors holding each slot
  logic [NumSlots-1:0][1:0] owners_q;
  logic done_frees, kill_frees, gives;

  assign gives = u_seq.start && u_seq.has_free;
  assign done_frees = sector_done_i && sector_done_info_i.has_slot;
  assign kill_frees = u_seq.kill_wait && u_seq.cur_has_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owners_q <= '0;
    end else if (u_seq.flush_take) begin
      owners_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        owners_q[s] <= owners_q[s] + 2'(gives && u_seq.free_slot == SlotW'(s)) -
            2'(done_frees && sector_done_info_i.slot == SlotW'(s)) -
            2'(kill_frees && u_seq.cur_slot_q == SlotW'(s));
      end
    end
  end

  // Where a held slot is recorded: in one tracking FIFO entry younger than a flush, or with the
  // current sector while it waits for its descriptor. We state it for one watched slot, which the
  // solver picks freely and keeps, because the sum over all slots is too slow to prove.
  localparam int unsigned TrackPtrW = $clog2(TrackDepth);

  logic [SlotW-1:0] watch_q;
  sector_track_t track[TrackDepth];
  logic [TrackCountW-1:0] stale;
  logic draining;
  logic recorded, recorded_twice;

  always_ff @(posedge clk_i) watch_q <= watch_slot_i;

  `FORMAL_ASSUME(WatchHeld, watch_slot_i == watch_q, clk_i, rst_ni)

  assign draining = flush || u_seq.fl_state_q == FlDrain;
  assign stale = draining ? u_seq.drain_left_q : '0;

  always_comb begin
    for (int i = 0; i < TrackDepth; i++) track[i] = u_seq.u_track.mem_q[i];
  end

  always_comb begin
    logic hit;
    recorded = u_seq.cur_active_q && u_seq.cur_wait_q && u_seq.cur_has_slot_q &&
        u_seq.cur_slot_q == watch_q;
    recorded_twice = 1'b0;
    for (int i = 0; i < TrackDepth; i++) begin
      logic [TrackPtrW-1:0] age;
      age = TrackPtrW'(i) - u_seq.u_track.rd_ptr_q;
      hit = TrackCountW'(age) < u_seq.u_track.count_q && TrackCountW'(age) >= stale &&
          track[i].has_slot && track[i].slot == watch_q;
      recorded_twice |= recorded && hit;
      recorded |= hit;
    end
  end

  `FORMAL_ASSERT(SectorInsideGate, !u_seq.cur_active_q || u_seq.gate_q, clk_i, rst_ni)
  `FORMAL_ASSERT(HeldWhereRecorded, recorded == (owners_q[watch_q] != '0), clk_i, rst_ni)
  `FORMAL_ASSERT(RecordedOnce, !recorded_twice, clk_i, rst_ni)
  `FORMAL_ASSERT(
      TrackPointersMatch,
      u_seq.u_track.wr_ptr_q == u_seq.u_track.rd_ptr_q + TrackPtrW'(u_seq.u_track.count_q), clk_i,
      rst_ni)
  `FORMAL_ASSERT(TrackLevelInRange, 32'(u_seq.u_track.count_q) <= TrackDepth, clk_i, rst_ni)
  `FORMAL_ASSERT(StaleInTrack, stale <= u_seq.u_track.count_q, clk_i, rst_ni)

  // A slot goes only to a sector when no other holds it, and is freed once by its own sector
  logic [1:0] watched;

  assign watched = owners_q[watch_q];

  `FORMAL_ASSERT(GivenOnlyWhenFree, !(gives && u_seq.free_slot == watch_q) || watched == '0, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(DoneFreesHeldSlot,
                 !(done_frees && sector_done_info_i.slot == watch_q) || watched == 2'd1, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(KillFreesHeldSlot,
                 !(kill_frees && u_seq.cur_slot_q == watch_q) || watched == 2'd1, clk_i, rst_ni)
  `FORMAL_ASSERT(
      OneFreeAtATime,
      !(done_frees && kill_frees && sector_done_info_i.slot == watch_q && u_seq.cur_slot_q == watch_q),
      clk_i, rst_ni)
  `FORMAL_ASSERT(LiveMatchesHolders, u_seq.live_q[watch_q] == (watched != '0), clk_i, rst_ni)
  `FORMAL_ASSERT(OneHolderPerSlot, watched <= 2'd1, clk_i, rst_ni)

endmodule
