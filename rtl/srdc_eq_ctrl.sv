// Segment sequencing of the equalizer
//
// Sectors are taken from the elastic buffer in order and cut into segment
// streams of warm-up, body and tail, issuing one buffer read per clock with a
// token that tells the FIR what the beat is. A stream starts only when its
// bank entry is in a coefficient set, and the spare set is loaded one segment
// ahead, so a bank change costs no beats. Positions count the two history
// beats first, so data beat j of the sector is position j + 2.
module srdc_eq_ctrl
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  ctx_t                    [NumSlots-1:0] ctx_i,
    input  logic                                   sec_valid_i,
    input  eb_sector_t                             sec_i,
    output logic                                   sec_pop_o,
    input  logic                                   end_valid_i,
    input  eb_end_t                                end_i,
    output logic                                   end_pop_o,
    input  logic                    [    PosW-1:0] wr_count_i,
    output logic                                   rd_en_o,
    output logic                    [ EbAddrW-1:0] rd_addr_o,
    output logic                                   keep_valid_o,
    output logic                    [  EbPtrW-1:0] keep_ptr_o,
    output logic                                   load_start_o,
    output logic                                   load_set_o,
    output logic                                   load_copy_o,
    output logic                    [   BankW-1:0] load_bank_o,
    input  logic                                   load_busy_i,
    input  logic                                   load_done_i,
    input  target_pair_t            [         1:0] target_i,
    input  logic                    [         1:0] set_busy_i,
    output logic                                   streaming_o,
    output logic                                   stream_set_o,
    output logic                                   tok_valid_o,
    output eq_tok_t                                tok_o,
    input  logic                                   seg_bank_valid_i,
    input  srdc_est_pkg::seg_bank_t                seg_bank_i,
    output logic                                   seg_bank_pop_o,
    input  logic                                   rec_room_i,
    output logic                                   rec_claim_o
);
  `include "srdc_assert.svh"

  // Sequencing state
  ctrl_state_e state_q;
  ctrl_state_e state_d;

  // Current sector
  logic [SeqW-1:0] sec_seq_q;
  logic [EbPtrW-1:0] sec_base_q;
  logic sec_has_slot_q;
  logic [SlotW-1:0] sec_slot_q;
  logic [TagW-1:0] sec_tag_q;
  logic conv_q;
  logic copy_q;
  logic [BankW-1:0] bank_init_q;
  logic bank_auto_q;
  logic [LlrShiftW-1:0] llr_shift_q;
  logic [StateW-1:0] init_state_q;

  // Current segment
  logic [SegCntW-1:0] seg_q;
  logic [PosW-1:0] rd_pos_q;
  logic [PosW-1:0] emit_pos_q;
  logic [PosW-1:0] stop_pos_q;
  logic [PosW-1:0] keep_pos_q;
  seg_hdr_t hdr_q;

  // Coefficient sets
  logic cur_set_q;
  logic cur_valid_q;
  logic cur_copy_q;
  logic [BankW-1:0] cur_bank_q;
  logic chain_q;
  logic spare_valid_q;
  logic spare_pend_q;
  logic [SeqW-1:0] spare_seq_q;
  logic spare_copy_q;
  logic [BankW-1:0] spare_bank_q;

  // Sector lookups
  ctx_t head_ctx;
  logic [StateW-1:0] head_init_state;
  logic [1:0] head_sync;

  assign head_ctx = ctx_i[sec_i.slot];
  assign head_sync = head_ctx.fe.sync_pattern[1:0];
  assign head_init_state = (head_ctx.desc.mode == ModeConv) ?
      {1'b0, head_sync[1], 1'b0, head_sync[0]} : {head_sync[1], head_sync[1], head_sync[0], head_sync[0]};

  // Segment extent
  logic ended;
  logic [PosW-1:0] seg_base;
  logic seg_exists;
  logic seg_none;
  logic sector_final;

  assign ended = end_valid_i;
  assign seg_base = PosW'({seg_q, 8'b0});
  assign seg_exists = ended ? (end_i.nbeats > seg_base) : (wr_count_i > seg_base + PosW'(HistBeats));
  assign seg_none = ended && !(end_i.nbeats > seg_base);
  assign sector_final = ended && (PosW'((end_i.nbeats - 1'b1) >> 8) == PosW'(seg_q));

  // Bank of the segment. With bank_auto, segments after the first wait for the estimator's entry,
  // and the head entry while a segment streams is the next segment's, so its set loads early.
  logic seg_bank_ok;
  logic [BankW-1:0] seg_bank;
  logic next_known;
  logic early_need;

  assign next_known = bank_auto_q && seg_bank_valid_i && (seg_bank_i.seq == sec_seq_q);
  assign seg_bank_ok = (seg_q == '0) || !bank_auto_q || next_known;
  assign seg_bank = ((seg_q == '0) || !bank_auto_q) ? bank_init_q : seg_bank_i.bank;
  assign early_need = (state_q == CtrlStream) && next_known
      && !(cur_valid_q && cur_bank_q == seg_bank_i.bank);

  logic reuse;
  logic spare_match;
  logic go;
  logic new_set;

  // A set carries over to the next sector only if that sector had started before this one
  // finished here. Both slots then held the table copy, so software cannot have rewritten it.
  assign reuse = cur_valid_q && (cur_bank_q == seg_bank)
      && ((seg_q != '0) || (chain_q && cur_copy_q == copy_q));
  assign spare_match = spare_valid_q && (spare_seq_q == sec_seq_q) && (spare_copy_q == copy_q)
      && (spare_bank_q == seg_bank);
  assign go = (state_q == CtrlSegWait) && seg_exists && seg_bank_ok && (reuse || spare_match)
      && rec_room_i;

  // Entries left for a closed sector are dropped, so that one can never stand in front of the
  // next sector's entries and stall it
  logic closed_valid_q;
  logic [SeqW-1:0] closed_seq_q;
  logic stale;

  assign stale = seg_bank_valid_i && closed_valid_q && (seg_bank_i.seq == closed_seq_q);
  assign seg_bank_pop_o = (go && bank_auto_q && (seg_q != '0)) || stale;
  assign new_set = reuse ? cur_set_q : !cur_set_q;

  // Read position in the stream
  logic [PosW-1:0] nbeats_pos;
  logic avail;
  logic zero;
  logic emit;
  logic len_end;
  logic tail_end;
  logic final_beat;
  logic issue;

  assign nbeats_pos = end_i.nbeats + PosW'(HistBeats);
  assign avail = ended || (rd_pos_q < wr_count_i);
  assign zero = ended && (rd_pos_q >= nbeats_pos);
  assign emit = rd_pos_q >= emit_pos_q;
  assign len_end = ended && (rd_pos_q == nbeats_pos + PosW'(FirReach - 1));
  assign tail_end = (rd_pos_q == stop_pos_q);
  assign final_beat = emit && (len_end || tail_end);
  assign issue = (state_q == CtrlStream) && avail;

  // Empty packets, a sector with no data columns or one whose data never came
  logic empty_from_head;
  logic empty_from_sector;
  seg_hdr_t empty_hdr;
  eq_tok_t empty_tok;

  assign empty_from_head   = (state_q == CtrlIdle) && sec_valid_i && sec_i.empty && rec_room_i;
  assign empty_from_sector = (state_q == CtrlSegWait) && seg_none && (seg_q == '0) && rec_room_i;

  always_comb begin
    empty_hdr = '0;
    empty_hdr.empty = 1'b1;
    if (empty_from_head) begin
      empty_hdr.has_slot = sec_i.has_slot;
      empty_hdr.slot     = sec_i.slot;
      empty_hdr.tag      = sec_i.tag;
      empty_hdr.status   = sec_i.status;
    end else begin
      empty_hdr.has_slot = sec_has_slot_q;
      empty_hdr.slot     = sec_slot_q;
      empty_hdr.tag      = sec_tag_q;
      empty_hdr.status   = end_i.status;
    end

    empty_tok = '0;
    empty_tok.emit = 1'b1;
    empty_tok.set = cur_set_q;
    empty_tok.meta.sos = 1'b1;
    empty_tok.meta.eos = 1'b1;
    empty_tok.meta.last = 1'b1;
    empty_tok.meta.status = empty_hdr.status;
    empty_tok.meta.hdr = empty_hdr;
  end

  // Tokens and buffer reads
  always_comb begin
    tok_valid_o = 1'b0;
    tok_o = empty_tok;

    if (issue) begin
      tok_valid_o = 1'b1;
      tok_o.shift = 1'b1;
      tok_o.zero = zero;
      tok_o.lane1_off = conv_q;
      tok_o.emit = emit;
      tok_o.set = cur_set_q;
      tok_o.meta.sos = (rd_pos_q == emit_pos_q);
      tok_o.meta.eos = final_beat;
      tok_o.meta.last = final_beat && sector_final;
      tok_o.meta.ncol = len_end ? end_i.last_ncol : NcolW'(ColsPerBeat);
      tok_o.meta.status = (final_beat && sector_final) ? end_i.status : '0;
      tok_o.meta.hdr = hdr_q;
    end else if (empty_from_head || empty_from_sector) begin
      tok_valid_o = 1'b1;
    end
  end

  // Every stream and every empty packet takes a dispatch record, so each one claims its place first
  logic sector_none;

  assign sector_none = seg_none && ((seg_q != '0) || rec_room_i);
  assign rec_claim_o = go || empty_from_head || empty_from_sector;

  assign rd_en_o = issue && !zero;
  assign rd_addr_o = EbAddrW'(sec_base_q + EbPtrW'(rd_pos_q));

  // Sector and segment sequencing
  always_comb begin
    state_d   = state_q;
    sec_pop_o = 1'b0;
    end_pop_o = 1'b0;

    unique case (state_q)
      CtrlIdle: begin
        if (sec_valid_i && (!sec_i.empty || rec_room_i)) begin
          sec_pop_o = 1'b1;
          if (!sec_i.empty) begin
            state_d = CtrlSegWait;
          end
        end
      end

      CtrlSegWait: begin
        if (sector_none) begin
          end_pop_o = 1'b1;
          state_d   = CtrlIdle;
        end else if (go) begin
          state_d = CtrlStream;
        end
      end

      CtrlStream: begin
        if (issue && final_beat) begin
          if (sector_final) begin
            end_pop_o = 1'b1;
            state_d   = CtrlIdle;
          end else begin
            state_d = CtrlSegWait;
          end
        end
      end

      default: state_d = CtrlIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_valid_q <= 1'b0;
      closed_seq_q   <= '0;
    end else if (flush_i) begin
      closed_valid_q <= 1'b0;
    end else if (end_pop_o) begin
      closed_valid_q <= 1'b1;
      closed_seq_q   <= sec_seq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CtrlIdle;
      seg_q      <= '0;
      rd_pos_q   <= '0;
      emit_pos_q <= '0;
      stop_pos_q <= '0;
      keep_pos_q <= '0;
    end else if (flush_i) begin
      state_q <= CtrlIdle;
    end else begin
      state_q <= state_d;

      if (state_q == CtrlIdle && sec_valid_i && !sec_i.empty) begin
        seg_q      <= '0;
        rd_pos_q   <= '0;
        keep_pos_q <= '0;
      end

      if (go) begin
        if (seg_q == '0) begin
          emit_pos_q <= PosW'(HistBeats + FirReach);
        end else begin
          emit_pos_q <= seg_base - PosW'(WarmBeats - HistBeats - FirReach);
        end
        rd_pos_q   <= keep_pos_q;
        stop_pos_q <= seg_base + PosW'(HistBeats + BodyBeats + TailBeats - 1 + FirReach);
        keep_pos_q <= seg_base + PosW'(HistBeats + BodyBeats - WarmBeats - FirReach);
      end

      if (issue) begin
        rd_pos_q <= rd_pos_q + 1'b1;
        if (final_beat && !sector_final) begin
          seg_q <= seg_q + 1'b1;
        end
      end
    end
  end

  // Sector fields, held while the sector is current
  always_ff @(posedge clk_i) begin
    if (state_q == CtrlIdle && sec_valid_i) begin
      sec_seq_q      <= sec_i.seq;
      sec_base_q     <= sec_i.base;
      sec_has_slot_q <= sec_i.has_slot;
      sec_slot_q     <= sec_i.slot;
      sec_tag_q      <= sec_i.tag;
      conv_q         <= (head_ctx.desc.mode == ModeConv);
      copy_q         <= head_ctx.table_copy;
      bank_init_q    <= head_ctx.desc.bank_init;
      bank_auto_q    <= head_ctx.desc.bank_auto;
      llr_shift_q    <= head_ctx.det.llr_shift;
      init_state_q   <= head_init_state;
    end
  end

  // Segment header, targets by value from the set the segment uses
  always_ff @(posedge clk_i) begin
    if (go) begin
      hdr_q            <= '0;
      hdr_q.has_slot   <= sec_has_slot_q;
      hdr_q.slot       <= sec_slot_q;
      hdr_q.tag        <= sec_tag_q;
      hdr_q.seg_idx    <= seg_q[SegIdxW-1:0];
      hdr_q.first      <= (seg_q == '0);
      hdr_q.conv       <= conv_q;
      hdr_q.init_state <= (seg_q == '0) ? init_state_q : '0;
      hdr_q.llr_shift  <= llr_shift_q;
      hdr_q.bank       <= seg_bank;
      hdr_q.target     <= target_i[new_set];
    end
  end

  // Spare set, loaded for the next segment that needs a new entry
  logic cur_need;
  logic head_need;
  logic [SeqW-1:0] want_seq;
  logic want_copy;
  logic [BankW-1:0] want_bank;
  logic spare_holds;
  logic head_reuses;

  assign cur_need = ((state_q == CtrlSegWait) && seg_bank_ok && !reuse) || early_need;
  assign head_reuses = cur_valid_q && (cur_copy_q == head_ctx.table_copy)
      && (cur_bank_q == head_ctx.desc.bank_init) && ((state_q == CtrlStream)
      || (state_q == CtrlSegWait && reuse) || (state_q == CtrlIdle && chain_q));
  assign head_need = sec_valid_i && !sec_i.empty && !head_reuses;
  assign want_seq = cur_need ? sec_seq_q : sec_i.seq;
  assign want_copy = cur_need ? copy_q : head_ctx.table_copy;
  assign want_bank = early_need ? seg_bank_i.bank : cur_need ? seg_bank : head_ctx.desc.bank_init;

  assign spare_holds = (spare_valid_q || spare_pend_q) && (spare_seq_q == want_seq)
      && (spare_copy_q == want_copy) && (spare_bank_q == want_bank);

  assign load_start_o = (cur_need || head_need) && !spare_holds && !load_busy_i
      && !set_busy_i[!cur_set_q] && !go;
  assign load_set_o = !cur_set_q;
  assign load_copy_o = want_copy;
  assign load_bank_o = want_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_set_q     <= 1'b0;
      cur_valid_q   <= 1'b0;
      cur_copy_q    <= 1'b0;
      cur_bank_q    <= '0;
      chain_q       <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_pend_q  <= 1'b0;
      spare_seq_q   <= '0;
      spare_copy_q  <= 1'b0;
      spare_bank_q  <= '0;
    end else if (flush_i) begin
      cur_valid_q   <= 1'b0;
      chain_q       <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_pend_q  <= 1'b0;
    end else begin
      if (load_start_o) begin
        spare_valid_q <= 1'b0;
        spare_pend_q  <= 1'b1;
        spare_seq_q   <= want_seq;
        spare_copy_q  <= want_copy;
        spare_bank_q  <= want_bank;
      end else if (load_done_i) begin
        spare_valid_q <= 1'b1;
        spare_pend_q  <= 1'b0;
      end

      if (issue && final_beat && sector_final) begin
        chain_q <= sec_valid_i && !sec_i.empty;
      end else if (empty_from_head || (state_q == CtrlSegWait && sector_none)) begin
        chain_q <= 1'b0;
      end

      if (go && !reuse) begin
        cur_set_q     <= !cur_set_q;
        cur_valid_q   <= 1'b1;
        cur_copy_q    <= spare_copy_q;
        cur_bank_q    <= spare_bank_q;
        spare_valid_q <= 1'b0;
      end
    end
  end

  assign streaming_o  = (state_q == CtrlStream);
  assign stream_set_o = cur_set_q;

  // Oldest beat still to be read, the current read or the next segment's first
  // Only the low bits reach the pointer, which wraps with the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PosW-1:0] keep_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads past the sector's end are zero fills, so they hold nothing in the buffer
  logic [PosW-1:0] need_pos;

  assign need_pos = (ended && nbeats_pos < rd_pos_q) ? nbeats_pos : rd_pos_q;
  assign keep_pos = (need_pos < keep_pos_q) ? need_pos : keep_pos_q;
  assign keep_valid_o = (state_q != CtrlIdle);
  assign keep_ptr_o = sec_base_q + keep_pos[EbPtrW-1:0];

  `SRDC_ASSERT(ReadOnlyWritten, rd_en_o |-> (ended || rd_pos_q < wr_count_i), clk_i, rst_ni)
  `SRDC_ASSERT(SetFixedInStream, (state_q == CtrlStream) |=> (flush_i || $past(flush_i) || $stable
                                 (cur_set_q)), clk_i, rst_ni)
  `SRDC_ASSERT(SpareNotInUse, load_start_o |-> !set_busy_i[load_set_o] && load_set_o != cur_set_q,
               clk_i, rst_ni)
  `SRDC_ASSERT(SwapNeedsLoadedSet, (go && !reuse) |-> (spare_valid_q && !load_busy_i), clk_i,
               rst_ni)
  `SRDC_ASSERT(NoSegmentAfterFirstWithoutBody,
               (state_q == CtrlSegWait && seg_none) |-> (seg_q == '0), clk_i, rst_ni)
  `SRDC_ASSERT(EndPopWithRecord, end_pop_o |-> end_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(ClaimWithRoom, rec_claim_o |-> rec_room_i, clk_i, rst_ni)
  `SRDC_ASSERT(SegmentIndexInRange, (state_q != CtrlIdle) |-> (32'(seg_q) < 64), clk_i, rst_ni)
  `SRDC_ASSERT(StateKnown, !$isunknown(state_q), clk_i, rst_ni)
  `SRDC_ASSERT(BankEntryInOrder,
               seg_bank_pop_o && !stale |-> (seg_bank_i.seg == seg_q[SegIdxW-1:0]), clk_i, rst_ni)
  `SRDC_ASSERT(StaleNotTaken, stale |-> !(go && bank_auto_q && (seg_q != '0)), clk_i, rst_ni)

  `SRDC_COVER(CoverWaitForRecord, (state_q == CtrlSegWait) && seg_exists && !rec_room_i, clk_i,
              rst_ni)

endmodule
