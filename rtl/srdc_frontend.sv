// Front end with the ingress of both readers and timing recovery
module srdc_frontend
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         flush_i,
    input  logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_r0_i,
    input  logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_r1_i,
    input  logic                                         sec_start_i,
    input  logic                                         sec_first_i,
    input  logic                                         sec_ctx_valid_i,
    input  ctx_t                                         sec_ctx_i,
    input  logic                                         sec_has_slot_i,
    input  logic        [        SlotW-1:0]              sec_slot_i,
    input  logic        [         TagW-1:0]              sec_tag_i,
    input  status_t                                      sec_status_i,
    input  logic                                         sec_abort_i,
    output logic                                         sec_end_o,
    input  logic                                         retire_valid_i,
    output logic                                         retire_ready_o,
    input  logic        [         TagW-1:0]              retire_tag_i,
    input  status_t                                      retire_status_i,
    output logic                                         fe_valid_o,
    output fe_beat_t                                     fe_beat_o,
    output logic                                         erase_inc_o,
    output logic        [        SlotW-1:0]              erase_slot_o,
    output logic        [        NcolW-1:0]              erase_cols_o,
    output logic                                         slip_o,
    output logic        [        SlotW-1:0]              slip_slot_o,
    output logic                                         sync_o,
    output logic                                         sync_found_o,
    output logic        [        SlotW-1:0]              sync_slot_o
);
  `include "srdc_assert.svh"

  logic ing_start, ing_run, ing_freeze;
  mark_t ing_mark, mark0, mark1;
  fe_cfg_t ing_cfg;
  clk_samples_t z0, z1;
  logic [SamplesPerClk-1:0] erase0, erase1;

  srdc_ingress u_ingress0 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .afe_i   (afe_r0_i),
      .start_i (ing_start),
      .run_i   (ing_run),
      .cfg_i   (ing_cfg),
      .mark_i  (ing_mark),
      .freeze_i(ing_freeze),
      .z_o     (z0),
      .erase_o (erase0),
      .mark_o  (mark0)
  );

  srdc_ingress u_ingress1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .afe_i   (afe_r1_i),
      .start_i (ing_start),
      .run_i   (ing_run),
      .cfg_i   (ing_cfg),
      .mark_i  (ing_mark),
      .freeze_i(ing_freeze),
      .z_o     (z1),
      .erase_o (erase1),
      .mark_o  (mark1)
  );

  srdc_timing u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .sec_start_i    (sec_start_i),
      .sec_first_i    (sec_first_i),
      .sec_ctx_valid_i(sec_ctx_valid_i),
      .sec_ctx_i      (sec_ctx_i),
      .sec_has_slot_i (sec_has_slot_i),
      .sec_slot_i     (sec_slot_i),
      .sec_tag_i      (sec_tag_i),
      .sec_status_i   (sec_status_i),
      .sec_abort_i    (sec_abort_i),
      .sec_end_o      (sec_end_o),
      .retire_valid_i (retire_valid_i),
      .retire_ready_o (retire_ready_o),
      .retire_tag_i   (retire_tag_i),
      .retire_status_i(retire_status_i),
      .ing_start_o    (ing_start),
      .ing_run_o      (ing_run),
      .ing_mark_o     (ing_mark),
      .ing_cfg_o      (ing_cfg),
      .ing_freeze_o   (ing_freeze),
      .z0_i           (z0),
      .erase0_i       (erase0),
      .z1_i           (z1),
      .erase1_i       (erase1),
      .mark_i         (mark0),
      .fe_valid_o     (fe_valid_o),
      .fe_beat_o      (fe_beat_o),
      .erase_inc_o    (erase_inc_o),
      .erase_slot_o   (erase_slot_o),
      .erase_cols_o   (erase_cols_o),
      .slip_o         (slip_o),
      .slip_slot_o    (slip_slot_o),
      .sync_o         (sync_o),
      .sync_found_o   (sync_found_o),
      .sync_slot_o    (sync_slot_o)
  );

  `SRDC_ASSERT(IngressInStep, mark0 == mark1, clk_i, rst_ni)
  `SRDC_ASSERT(NoBeatAfterReset, fe_valid_o |-> !$past(flush_i), clk_i, rst_ni)

endmodule
