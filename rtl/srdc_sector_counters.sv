// Per-slot sector counters: erasures, loop slips, sync result and offset bins
module srdc_sector_counters
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic        [     SlotW-1:0] clear_slot_i,
    input  logic        [  NumSlots-1:0] live_i,
    input  logic                         flush_pending_i,
    input  logic                         erase_inc_i,
    input  logic        [     SlotW-1:0] erase_slot_i,
    input  logic        [EraseColsW-1:0] erase_cols_i,
    input  logic                         slip_i,
    input  logic        [     SlotW-1:0] slip_slot_i,
    input  logic                         sync_i,
    input  logic                         sync_found_i,
    input  logic        [     SlotW-1:0] sync_slot_i,
    input  logic                         bin_i,
    input  logic        [     SlotW-1:0] bin_slot_i,
    input  logic        [      BinW-1:0] bin_value_i,
    output sector_cnt_t [  NumSlots-1:0] cnt_o
);
  `include "srdc_assert.svh"

  localparam logic [SectorCntW-1:0] CntMax = '1;
  localparam logic [HistW-1:0] HistMax = '1;

  sector_cnt_t [NumSlots-1:0] cnt_d, cnt_q;

  always_comb begin
    cnt_d = cnt_q;
    for (int s = 0; s < NumSlots; s++) begin
      // Drop reports to a slot that is not live. A reset can close the packet of a sector that
      // is still on the media, and the front end and the estimator report for its freed slot
      // until flush_o.
      if (clear_i && clear_slot_i == SlotW'(s)) begin
        cnt_d[s] = '0;
      end else if (live_i[s]) begin
        if (erase_inc_i && erase_slot_i == SlotW'(s)) begin
          if (cnt_q[s].erase_cols > CntMax - SectorCntW'(erase_cols_i)) begin
            cnt_d[s].erase_cols = CntMax;
          end else begin
            cnt_d[s].erase_cols = cnt_q[s].erase_cols + SectorCntW'(erase_cols_i);
          end
        end

        if (slip_i && slip_slot_i == SlotW'(s) && cnt_q[s].slips != CntMax) begin
          cnt_d[s].slips = cnt_q[s].slips + 1'b1;
        end

        if (sync_i && sync_slot_i == SlotW'(s)) begin
          cnt_d[s].sync_valid = 1'b1;
          cnt_d[s].sync_found = sync_found_i;
        end

        if (bin_i && bin_slot_i == SlotW'(s)) begin
          cnt_d[s].bin_valid = 1'b1;
          cnt_d[s].final_bin = bin_value_i;
          if (cnt_q[s].hist[bin_value_i] != HistMax) begin
            cnt_d[s].hist[bin_value_i] = cnt_q[s].hist[bin_value_i] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign cnt_o = cnt_q;

  // Reports only reach live slots, except while a flush is pending
  `SRDC_ASSERT(EraseToLiveSlot, erase_inc_i |-> live_i[erase_slot_i] || flush_pending_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(SlipToLiveSlot, slip_i |-> live_i[slip_slot_i] || flush_pending_i, clk_i, rst_ni)
  `SRDC_ASSERT(SyncToLiveSlot, sync_i |-> live_i[sync_slot_i] || flush_pending_i, clk_i, rst_ni)
  `SRDC_ASSERT(BinToLiveSlot, bin_i |-> live_i[bin_slot_i] || flush_pending_i, clk_i, rst_ni)
  `SRDC_ASSERT(EraseColsInBeat, erase_inc_i |-> erase_cols_i <= 3'd4, clk_i, rst_ni)

endmodule
