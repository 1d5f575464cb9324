// Equivalence miter of srdc_col_assembly against a mutated copy of it
module srdc_m28_miter
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    input logic                         port_run_start_i,
    input logic                         port_busy_i,
    input logic                         port_live_i,
    input logic     [         GenW-1:0] port_gen_i,
    input mode_e                        mode_i,
    input logic     [         LenW-1:0] length_i,
    input logic                         has_slot_i,
    input logic     [        SlotW-1:0] slot_i,
    input logic     [         TagW-1:0] tag_i,
    input status_t                      status_i,
    input logic                         held_abort_i,
    input logic                         held_has_slot_i,
    input logic     [        SlotW-1:0] held_slot_i,
    input logic     [         TagW-1:0] held_tag_i,
    input status_t                      held_status_i,
    input logic                         run_start_i,
    input logic     [         GenW-1:0] gen_i,
    input logic                         abort_i,
    input logic                         nom_end_i,
    input logic                         closed_i,
    input logic     [SamplesPerClk-1:0] valid_i,
    input rsample_t [SamplesPerClk-1:0] sample_i,
    input logic     [      SmpIdxW-1:0] kbase_i,
    input logic                         found_i,
    input logic     [      SmpIdxW-1:0] ks_i,
    input logic                         slip_i,
    input logic                         retire_valid_i,
    input logic     [         TagW-1:0] retire_tag_i,
    input status_t                      retire_status_i
);

  // Everything the module drives, packed for one comparison
  typedef struct packed {
    logic retire_ready;
    logic fe_valid;
    fe_beat_t fe_beat;
    logic sec_end;
    logic erase_inc;
    logic [SlotW-1:0] erase_slot;
    logic [NcolW-1:0] erase_cols;
    logic slip;
    logic [SlotW-1:0] slip_slot;
    logic sync;
    logic sync_found;
    logic [SlotW-1:0] sync_slot;
  } outputs_t;

  outputs_t gold, gate;

  srdc_col_assembly u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .port_run_start_i(port_run_start_i),
      .port_busy_i     (port_busy_i),
      .port_live_i     (port_live_i),
      .port_gen_i      (port_gen_i),
      .mode_i          (mode_i),
      .length_i        (length_i),
      .has_slot_i      (has_slot_i),
      .slot_i          (slot_i),
      .tag_i           (tag_i),
      .status_i        (status_i),
      .held_abort_i    (held_abort_i),
      .held_has_slot_i (held_has_slot_i),
      .held_slot_i     (held_slot_i),
      .held_tag_i      (held_tag_i),
      .held_status_i   (held_status_i),
      .run_start_i     (run_start_i),
      .gen_i           (gen_i),
      .abort_i         (abort_i),
      .nom_end_i       (nom_end_i),
      .closed_i        (closed_i),
      .valid_i         (valid_i),
      .sample_i        (sample_i),
      .kbase_i         (kbase_i),
      .found_i         (found_i),
      .ks_i            (ks_i),
      .slip_i          (slip_i),
      .retire_valid_i  (retire_valid_i),
      .retire_ready_o  (gold.retire_ready),
      .retire_tag_i    (retire_tag_i),
      .retire_status_i (retire_status_i),
      .fe_valid_o      (gold.fe_valid),
      .fe_beat_o       (gold.fe_beat),
      .sec_end_o       (gold.sec_end),
      .erase_inc_o     (gold.erase_inc),
      .erase_slot_o    (gold.erase_slot),
      .erase_cols_o    (gold.erase_cols),
      .slip_o          (gold.slip),
      .slip_slot_o     (gold.slip_slot),
      .sync_o          (gold.sync),
      .sync_found_o    (gold.sync_found),
      .sync_slot_o     (gold.sync_slot)
  );

  srdc_col_assembly_mutant u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .port_run_start_i(port_run_start_i),
      .port_busy_i     (port_busy_i),
      .port_live_i     (port_live_i),
      .port_gen_i      (port_gen_i),
      .mode_i          (mode_i),
      .length_i        (length_i),
      .has_slot_i      (has_slot_i),
      .slot_i          (slot_i),
      .tag_i           (tag_i),
      .status_i        (status_i),
      .held_abort_i    (held_abort_i),
      .held_has_slot_i (held_has_slot_i),
      .held_slot_i     (held_slot_i),
      .held_tag_i      (held_tag_i),
      .held_status_i   (held_status_i),
      .run_start_i     (run_start_i),
      .gen_i           (gen_i),
      .abort_i         (abort_i),
      .nom_end_i       (nom_end_i),
      .closed_i        (closed_i),
      .valid_i         (valid_i),
      .sample_i        (sample_i),
      .kbase_i         (kbase_i),
      .found_i         (found_i),
      .ks_i            (ks_i),
      .slip_i          (slip_i),
      .retire_valid_i  (retire_valid_i),
      .retire_ready_o  (gate.retire_ready),
      .retire_tag_i    (retire_tag_i),
      .retire_status_i (retire_status_i),
      .fe_valid_o      (gate.fe_valid),
      .fe_beat_o       (gate.fe_beat),
      .sec_end_o       (gate.sec_end),
      .erase_inc_o     (gate.erase_inc),
      .erase_slot_o    (gate.erase_slot),
      .erase_cols_o    (gate.erase_cols),
      .slip_o          (gate.slip),
      .slip_slot_o     (gate.slip_slot),
      .sync_o          (gate.sync),
      .sync_found_o    (gate.sync_found),
      .sync_slot_o     (gate.sync_slot)
  );

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @* if (init_q) assume (!rst_ni);

  // The sample ring and the empty-packet queue have no reset. Both copies start from the same
  // arbitrary contents, because a difference there would not come from the mutant.
  always @* begin
    if (init_q) begin
      for (int i = 0; i < RingDepth; i++) begin
        assume (u_gold.ring_q[i] == u_gate.ring_q[i]);
      end
      for (int i = 0; i < EmptyQueueDepth; i++) begin
        assume (u_gold.u_empty_queue.mem_q[i] == u_gate.u_empty_queue.mem_q[i]);
      end
    end
  end

  // Every other register matches, and found_q may differ only while nothing reads it
  logic state_match;
  logic ring_match;
  logic queue_match;
  logic found_unread;

  always_comb begin
    ring_match = 1'b1;
    for (int i = 0; i < RingDepth; i++) begin
      ring_match &= u_gold.ring_q[i] == u_gate.ring_q[i];
    end
    queue_match = u_gold.u_empty_queue.wr_ptr_q == u_gate.u_empty_queue.wr_ptr_q &&
        u_gold.u_empty_queue.rd_ptr_q == u_gate.u_empty_queue.rd_ptr_q &&
        u_gold.u_empty_queue.count_q == u_gate.u_empty_queue.count_q;
    for (int i = 0; i < EmptyQueueDepth; i++) begin
      queue_match &= u_gold.u_empty_queue.mem_q[i] == u_gate.u_empty_queue.mem_q[i];
    end
  end

  assign state_match =
      u_gold.open_q == u_gate.open_q && u_gold.ended_q == u_gate.ended_q &&
      u_gold.trunc_q == u_gate.trunc_q && u_gold.stream_q == u_gate.stream_q &&
      u_gold.abort_q == u_gate.abort_q && u_gold.closed_q == u_gate.closed_q &&
      u_gold.sync_sent_q == u_gate.sync_sent_q && u_gold.srtr_q == u_gate.srtr_q &&
      u_gold.conv_q == u_gate.conv_q && u_gold.gen_q == u_gate.gen_q &&
      u_gold.length_q == u_gate.length_q && u_gold.has_slot_q == u_gate.has_slot_q &&
      u_gold.slot_q == u_gate.slot_q && u_gold.tag_q == u_gate.tag_q &&
      u_gold.status_q == u_gate.status_q && u_gold.wr_k_q == u_gate.wr_k_q &&
      u_gold.kstart_q == u_gate.kstart_q && u_gold.klast_q == u_gate.klast_q &&
      u_gold.rd_k_q == u_gate.rd_k_q && u_gold.limit_q == u_gate.limit_q &&
      u_gold.complete_q == u_gate.complete_q && u_gold.col_read_q == u_gate.col_read_q &&
      u_gold.empty_pend_q == u_gate.empty_pend_q &&
      u_gold.empty_status_q == u_gate.empty_status_q &&
      u_gold.run_count_q == u_gate.run_count_q &&
      u_gold.close_count_q == u_gate.close_count_q &&
      u_gold.retire_ready_o == u_gate.retire_ready_o && ring_match && queue_match;

  assign found_unread = u_gold.found_q == u_gate.found_q || (!u_gold.open_q && !u_gold.abort_q);

  // Checked from the first clock on, since under reset both copies show their reset values.
  // The control run keeps only the output check, so a mutant that is not equivalent must show
  // at the outputs.
  always @* begin
    outputs_equal : assert (gold == gate);
`ifndef OUTPUTS_ONLY
    state_equal : assert (state_match);
    found_equal_or_unread : assert (found_unread);
`endif
  end

endmodule
