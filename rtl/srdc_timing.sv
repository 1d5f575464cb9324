// Timing recovery for both readers.
// The control latches each sector and sends its markers in band with the ingress samples. One
// NCO places the instants, a cubic interpolator per reader and sample position computes them,
// and the loop, the sync search and the column assembly take the recovered samples from there.
// Every unit is laid out alone, so this level only connects them.
module srdc_timing
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    // Sequencer
    input  logic                             sec_start_i,
    input  logic                             sec_first_i,
    input  logic                             sec_ctx_valid_i,
    input  ctx_t                             sec_ctx_i,
    input  logic                             sec_has_slot_i,
    input  logic         [        SlotW-1:0] sec_slot_i,
    input  logic         [         TagW-1:0] sec_tag_i,
    input  status_t                          sec_status_i,
    input  logic                             sec_abort_i,
    output logic                             sec_end_o,
    input  logic                             retire_valid_i,
    output logic                             retire_ready_o,
    input  logic         [         TagW-1:0] retire_tag_i,
    input  status_t                          retire_status_i,
    // Ingress control and samples
    output logic                             ing_start_o,
    output logic                             ing_run_o,
    output mark_t                            ing_mark_o,
    output fe_cfg_t                          ing_cfg_o,
    output logic                             ing_freeze_o,
    input  clk_samples_t                     z0_i,
    input  logic         [SamplesPerClk-1:0] erase0_i,
    input  clk_samples_t                     z1_i,
    input  logic         [SamplesPerClk-1:0] erase1_i,
    input  mark_t                            mark_i,
    // Results
    output logic                             fe_valid_o,
    output fe_beat_t                         fe_beat_o,
    output logic                             erase_inc_o,
    output logic         [        SlotW-1:0] erase_slot_o,
    output logic         [        NcolW-1:0] erase_cols_o,
    output logic                             slip_o,
    output logic         [        SlotW-1:0] slip_slot_o,
    output logic                             sync_o,
    output logic                             sync_found_o,
    output logic         [        SlotW-1:0] sync_slot_o
);
  `include "srdc_assert.svh"

  // Control
  logic run_start, run;
  fe_cfg_t cfg, cfg_next;
  mark_t mark_a;
  logic [3:1][PosW-1:0] step_nom;
  logic dual_next, conv, srtr;

  assign ing_start_o = run_start;
  assign ing_run_o   = run;
  assign ing_cfg_o   = cfg;

  // NCO
  logic [4:1][PosW-1:0] step_loop;
  logic [SamplesPerClk-1:0] valid_b;
  logic [SamplesPerClk-1:0][1:0] pos0_b;
  logic [SamplesPerClk-1:0][MuW-1:0] mu0_b;
  logic [SamplesPerClk-1:0][2:0] pos1_b;
  logic [SamplesPerClk-1:0][MuW-1:0] mu1_b;
  logic [SmpIdxW-1:0] kbase_b;
  logic [SecClkW-1:0] sec_clk_b;
  mark_t mark_b;

  // Interpolators
  sample_t [SamplesPerClk-1:0][3:0] taps0, taps1;
  logic [SamplesPerClk-1:0] valid_y, valid_y1;
  sample_t [SamplesPerClk-1:0] y0_y, y1_y, y0_next, y1_next;

  // Loop and sync search
  logic loop_run, loop_run_start, loop_fresh, loop_same_step;
  logic [SamplesPerClk-1:0] loop_erase, slice_bits, in_window;
  logic [SmpIdxW-1:0] sync_kbase;
  logic slip;
  logic found;
  logic [SmpIdxW-1:0] ks;

  // Column assembly
  logic port_busy, port_live;
  logic [GenW-1:0] port_gen;
  sector_id_t open_head;
  logic held_abort, held_has_slot;
  logic [SlotW-1:0] held_slot;
  logic [TagW-1:0] held_tag;
  status_t held_status;
  logic asm_run_start, asm_abort, asm_nom_end, asm_closed;
  logic [GenW-1:0] asm_gen;
  logic [SamplesPerClk-1:0] asm_valid;
  rsample_t [SamplesPerClk-1:0] asm_sample;
  logic [SmpIdxW-1:0] asm_kbase;

  srdc_timing_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .sec_start_i     (sec_start_i),
      .sec_first_i     (sec_first_i),
      .sec_ctx_valid_i (sec_ctx_valid_i),
      .sec_ctx_i       (sec_ctx_i),
      .sec_has_slot_i  (sec_has_slot_i),
      .sec_slot_i      (sec_slot_i),
      .sec_tag_i       (sec_tag_i),
      .sec_status_i    (sec_status_i),
      .sec_abort_i     (sec_abort_i),
      .sec_end_i       (sec_end_o),
      .run_start_o     (run_start),
      .run_o           (run),
      .ing_mark_o      (ing_mark_o),
      .cfg_o           (cfg),
      .cfg_next_o      (cfg_next),
      .freeze_o        (ing_freeze_o),
      .z0_i            (z0_i),
      .erase0_i        (erase0_i),
      .z1_i            (z1_i),
      .erase1_i        (erase1_i),
      .mark_i          (mark_i),
      .nco_mark_o      (mark_a),
      .step_nom_o      (step_nom),
      .nco_valid_i     (valid_b),
      .pos0_i          (pos0_b),
      .pos1_i          (pos1_b),
      .kbase_i         (kbase_b),
      .sec_clk_i       (sec_clk_b),
      .nco_mark_i      (mark_b),
      .taps0_o         (taps0),
      .taps1_o         (taps1),
      .y_valid_i       (valid_y),
      .y0_i            (y0_y),
      .y1_i            (y1_y),
      .dual_next_o     (dual_next),
      .conv_o          (conv),
      .srtr_o          (srtr),
      .loop_run_o      (loop_run),
      .loop_run_start_o(loop_run_start),
      .loop_fresh_o    (loop_fresh),
      .loop_same_step_o(loop_same_step),
      .loop_erase_o    (loop_erase),
      .slice_o         (slice_bits),
      .in_window_o     (in_window),
      .sync_kbase_o    (sync_kbase),
      .port_busy_o     (port_busy),
      .port_live_o     (port_live),
      .port_gen_o      (port_gen),
      .open_o          (open_head),
      .held_abort_o    (held_abort),
      .held_has_slot_o (held_has_slot),
      .held_slot_o     (held_slot),
      .held_tag_o      (held_tag),
      .held_status_o   (held_status),
      .asm_run_start_o (asm_run_start),
      .asm_gen_o       (asm_gen),
      .asm_abort_o     (asm_abort),
      .asm_nom_end_o   (asm_nom_end),
      .asm_closed_o    (asm_closed),
      .asm_valid_o     (asm_valid),
      .asm_sample_o    (asm_sample),
      .asm_kbase_o     (asm_kbase)
  );

  srdc_nco u_nco (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .mark_i     (mark_a),
      .step_nom_i (step_nom),
      .step_loop_i(step_loop),
      .r1_phase_i (cfg.r1_phase),
      .valid_o    (valid_b),
      .pos0_o     (pos0_b),
      .mu0_o      (mu0_b),
      .pos1_o     (pos1_b),
      .mu1_o      (mu1_b),
      .kbase_o    (kbase_b),
      .sec_clk_o  (sec_clk_b),
      .mark_o     (mark_b)
  );

  for (genvar j = 0; j < SamplesPerClk; j++) begin : g_interp
    srdc_interp u_interp0 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_b[j]),
        .taps_i  (taps0[j]),
        .mu_i    (mu0_b[j]),
        .valid_o (valid_y[j]),
        .y_o     (y0_y[j]),
        .y_next_o(y0_next[j])
    );

    srdc_interp u_interp1 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_b[j]),
        .taps_i  (taps1[j]),
        .mu_i    (mu1_b[j]),
        .valid_o (valid_y1[j]),
        .y_o     (y1_y[j]),
        .y_next_o(y1_next[j])
    );
  end

  srdc_timing_loop u_loop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_i      (loop_run),
      .run_start_i(loop_run_start),
      .fresh_i    (loop_fresh),
      .same_step_i(loop_same_step),
      .take_i     (run_start),
      .valid_i    (valid_y),
      .y_next_i   (y0_next),
      .y1_next_i  (y1_next),
      .dual_next_i(dual_next),
      .conv_i     (conv),
      .erase_i    (loop_erase),
      .cfg_next_i (cfg_next),
      .step_o     (step_loop),
      .slip_o     (slip)
  );

  srdc_sync_search u_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .run_start_i(loop_run_start),
      .valid_i    (valid_y),
      .bit_i      (slice_bits),
      .in_window_i(in_window),
      .kbase_i    (sync_kbase),
      .srtr_i     (srtr),
      .pattern_i  (cfg.sync_pattern),
      .mask_i     (cfg.sync_mask),
      .tol_i      (cfg.sync_tol),
      .found_o    (found),
      .ks_o       (ks)
  );

  srdc_col_assembly u_asm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .port_run_start_i(run_start),
      .port_busy_i     (port_busy),
      .port_live_i     (port_live),
      .port_gen_i      (port_gen),
      .gen_i           (asm_gen),
      .mode_i          (open_head.mode),
      .length_i        (open_head.length),
      .has_slot_i      (open_head.has_slot),
      .slot_i          (open_head.slot),
      .tag_i           (open_head.tag),
      .status_i        (open_head.status),
      .held_abort_i    (held_abort),
      .held_has_slot_i (held_has_slot),
      .held_slot_i     (held_slot),
      .held_tag_i      (held_tag),
      .held_status_i   (held_status),
      .run_start_i     (asm_run_start),
      .abort_i         (asm_abort),
      .nom_end_i       (asm_nom_end),
      .closed_i        (asm_closed),
      .valid_i         (asm_valid),
      .sample_i        (asm_sample),
      .kbase_i         (asm_kbase),
      .found_i         (found),
      .ks_i            (ks),
      .slip_i          (slip),
      .retire_valid_i  (retire_valid_i),
      .retire_ready_o  (retire_ready_o),
      .retire_tag_i    (retire_tag_i),
      .retire_status_i (retire_status_i),
      .fe_valid_o      (fe_valid_o),
      .fe_beat_o       (fe_beat_o),
      .sec_end_o       (sec_end_o),
      .erase_inc_o     (erase_inc_o),
      .erase_slot_o    (erase_slot_o),
      .erase_cols_o    (erase_cols_o),
      .slip_o          (slip_o),
      .slip_slot_o     (slip_slot_o),
      .sync_o          (sync_o),
      .sync_found_o    (sync_found_o),
      .sync_slot_o     (sync_slot_o)
  );

  `SRDC_ASSERT(ReaderOneAligned, valid_y == valid_y1, clk_i, rst_ni)

endmodule
