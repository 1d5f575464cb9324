// Suevite-RDC read-channel datapath. The front end turns two readers' AFE
// samples into 4-column beats, the equalizer cuts them into per-segment
// streams with one bank each, and the detector runs four noise-predictive
// Viterbi engines with soft output before putting the segments back in order
// on the AXI4-Stream port. The sequencer gives every sector a context slot
// that travels with the data, and the registers hold tables and status.
module srdc_top
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AFE samples, element 0 earliest
    input logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_r0_i,
    input logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_r1_i,

    // Disk controller
    input  logic  read_gate_i,
    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    // AXI4-Stream to the sector decoder
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [AxisDataW-1:0] m_axis_tdata_o,
    output logic [AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic [AxisUserW-1:0] m_axis_tuser_o,

    // APB4 registers
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o
);
  `include "srdc_assert.svh"

  // Configuration and tables
  fe_cfg_t cfg_fe;
  det_cfg_t cfg_det;
  logic bank_active;
  logic swap_req;
  logic swap_take;
  logic copy_busy;
  logic dp_reset;
  logic flush_busy;
  logic flush_done;
  logic pair_lost;
  logic bank_req;
  logic bank_copy;
  logic [BankAddrW-1:0] bank_addr;
  logic bank_gnt;
  logic [ApbDataW-1:0] bank_rdata;
  logic thr_req;
  logic thr_copy;
  logic [ThrAddrW-1:0] thr_addr;
  logic thr_gnt;
  logic [ApbDataW-1:0] thr_rdata;
  logic stat_push;
  stat_rec_t stat_rec;

  // Sector contexts and control
  ctx_t [NumSlots-1:0] ctx;
  logic flush;
  logic flush_req;
  logic flush_ack;
  logic sector_done;
  sector_done_t sector_done_info;
  logic sec_start;
  logic sec_first;
  logic sec_has_slot;
  logic [SlotW-1:0] sec_slot;
  logic [TagW-1:0] sec_tag;
  status_t sec_status;
  logic sec_ctx_valid;
  ctx_t sec_ctx;
  logic sec_abort;
  logic sec_end;
  logic retire_valid;
  logic retire_ready;
  logic [TagW-1:0] retire_tag;
  status_t retire_status;

  // Per-sector counters
  logic erase_inc;
  logic [SlotW-1:0] erase_slot;
  logic [NcolW-1:0] erase_cols;
  logic slip;
  logic [SlotW-1:0] slip_slot;
  logic sync;
  logic sync_found;
  logic [SlotW-1:0] sync_slot;
  logic bin;
  logic [SlotW-1:0] bin_slot;
  logic [BinW-1:0] bin_value;

  // Banks of the segments after the first
  logic seg_bank_valid;
  srdc_est_pkg::seg_bank_t seg_bank;
  logic seg_bank_pop;

  // Datapath
  logic fe_valid;
  fe_beat_t fe_beat;
  logic eq_valid;
  eq_beat_t eq_beat;
  seg_hdr_t eq_hdr;
  logic rec_room, rec_claim;
  logic [2:0] overflow_cols;
  logic overrun;
  logic obuf_overrun;
  logic eb_lost;
  logic eb_drop;

  srdc_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .cfg_fe_o       (cfg_fe),
      .cfg_det_o      (cfg_det),
      .bank_active_o  (bank_active),
      .swap_req_o     (swap_req),
      .swap_take_i    (swap_take),
      .copy_busy_i    (copy_busy),
      .dp_reset_o     (dp_reset),
      .flush_busy_i   (flush_busy),
      .pair_lost_i    (pair_lost),
      .flush_done_i   (flush_done),
      .stat_push_i    (stat_push),
      .stat_rec_i     (stat_rec),
      .overflow_cols_i(OvfColsW'(overflow_cols)),
      .overrun_i      (overrun),
      .obuf_overrun_i (obuf_overrun),
      .eb_lost_i      (eb_lost),
      .bank_req_i     (bank_req),
      .bank_copy_i    (bank_copy),
      .bank_addr_i    (bank_addr),
      .bank_gnt_o     (bank_gnt),
      .bank_rdata_o   (bank_rdata),
      .thr_req_i      (thr_req),
      .thr_copy_i     (thr_copy),
      .thr_addr_i     (thr_addr),
      .thr_gnt_o      (thr_gnt),
      .thr_rdata_o    (thr_rdata)
  );

  srdc_sequencer u_sequencer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_gate_i       (read_gate_i),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready_o),
      .desc_i            (desc_i),
      .cfg_fe_i          (cfg_fe),
      .cfg_det_i         (cfg_det),
      .bank_active_i     (bank_active),
      .swap_req_i        (swap_req),
      .swap_take_o       (swap_take),
      .copy_busy_o       (copy_busy),
      .dp_reset_i        (dp_reset),
      .flush_busy_o      (flush_busy),
      .flush_done_o      (flush_done),
      .pair_lost_o       (pair_lost),
      .ctx_o             (ctx),
      .flush_o           (flush),
      .flush_req_o       (flush_req),
      .flush_ack_i       (flush_ack),
      .sector_done_i     (sector_done),
      .sector_done_info_i(sector_done_info),
      .sec_start_o       (sec_start),
      .sec_first_o       (sec_first),
      .sec_has_slot_o    (sec_has_slot),
      .sec_slot_o        (sec_slot),
      .sec_tag_o         (sec_tag),
      .sec_status_o      (sec_status),
      .sec_ctx_valid_o   (sec_ctx_valid),
      .sec_ctx_o         (sec_ctx),
      .sec_abort_o       (sec_abort),
      .sec_end_i         (sec_end),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready),
      .retire_tag_o      (retire_tag),
      .retire_status_o   (retire_status),
      .erase_inc_i       (erase_inc),
      .erase_slot_i      (erase_slot),
      .erase_cols_i      (OvfColsW'(erase_cols)),
      .slip_i            (slip),
      .slip_slot_i       (slip_slot),
      .sync_i            (sync),
      .sync_found_i      (sync_found),
      .sync_slot_i       (sync_slot),
      .bin_i             (bin),
      .bin_slot_i        (bin_slot),
      .bin_value_i       (bin_value),
      .stat_push_o       (stat_push),
      .stat_rec_o        (stat_rec)
  );

  srdc_frontend u_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .afe_r0_i       (afe_r0_i),
      .afe_r1_i       (afe_r1_i),
      .sec_start_i    (sec_start),
      .sec_first_i    (sec_first),
      .sec_ctx_valid_i(sec_ctx_valid),
      .sec_ctx_i      (sec_ctx),
      .sec_has_slot_i (sec_has_slot),
      .sec_slot_i     (sec_slot),
      .sec_tag_i      (sec_tag),
      .sec_status_i   (sec_status),
      .sec_abort_i    (sec_abort),
      .sec_end_o      (sec_end),
      .retire_valid_i (retire_valid),
      .retire_ready_o (retire_ready),
      .retire_tag_i   (retire_tag),
      .retire_status_i(retire_status),
      .fe_valid_o     (fe_valid),
      .fe_beat_o      (fe_beat),
      .erase_inc_o    (erase_inc),
      .erase_slot_o   (erase_slot),
      .erase_cols_o   (erase_cols),
      .slip_o         (slip),
      .slip_slot_o    (slip_slot),
      .sync_o         (sync),
      .sync_found_o   (sync_found),
      .sync_slot_o    (sync_slot)
  );

  srdc_offset_est u_offset_est (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .fe_valid_i  (fe_valid),
      .fe_beat_i   (fe_beat),
      .drop_i      (eb_drop),
      .ctx_i       (ctx),
      .thr_req_o   (thr_req),
      .thr_copy_o  (thr_copy),
      .thr_addr_o  (thr_addr),
      .thr_gnt_i   (thr_gnt),
      .thr_rdata_i (thr_rdata),
      .bin_o       (bin),
      .bin_slot_o  (bin_slot),
      .bin_value_o (bin_value),
      .bank_valid_o(seg_bank_valid),
      .bank_o      (seg_bank),
      .bank_pop_i  (seg_bank_pop)
  );

  srdc_eq2d u_eq2d (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .fe_valid_i      (fe_valid),
      .fe_beat_i       (fe_beat),
      .ctx_i           (ctx),
      .bank_req_o      (bank_req),
      .bank_copy_o     (bank_copy),
      .bank_addr_o     (bank_addr),
      .bank_gnt_i      (bank_gnt),
      .bank_rdata_i    (bank_rdata),
      .seg_bank_valid_i(seg_bank_valid),
      .seg_bank_i      (seg_bank),
      .seg_bank_pop_o  (seg_bank_pop),
      .eq_valid_o      (eq_valid),
      .eq_beat_o       (eq_beat),
      .eq_hdr_o        (eq_hdr),
      .rec_room_i      (rec_room),
      .rec_claim_o     (rec_claim),
      .eb_lost_o       (eb_lost),
      .eb_drop_o       (eb_drop)
  );

  srdc_detector u_detector (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .eq_valid_i        (eq_valid),
      .eq_beat_i         (eq_beat),
      .eq_hdr_i          (eq_hdr),
      .rec_room_o        (rec_room),
      .rec_claim_i       (rec_claim),
      .m_axis_tvalid_o   (m_axis_tvalid_o),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (m_axis_tdata_o),
      .m_axis_tkeep_o    (m_axis_tkeep_o),
      .m_axis_tlast_o    (m_axis_tlast_o),
      .m_axis_tuser_o    (m_axis_tuser_o),
      .sector_done_o     (sector_done),
      .sector_done_info_o(sector_done_info),
      .overflow_cols_o   (overflow_cols),
      .overrun_o         (overrun),
      .obuf_overrun_o    (obuf_overrun),
      .flush_req_i       (flush_req),
      .flush_ack_o       (flush_ack)
  );

  `SRDC_ASSERT_KNOWN(OutValidKnown, m_axis_tvalid_o, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(DescReadyKnown, desc_ready_o, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(PreadyKnown, pready_o, clk_i, rst_ni)

endmodule
