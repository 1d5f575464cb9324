// Equivalence miter of srdc_eq_lms against a mutated copy of it
module srdc_lms_miter
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_i,
    input ctx_t      [NumSlots-1:0] ctx_i,
    input logic                     shift_valid_i,
    input eq_meta_t                 shift_meta_i,
    input logic                     shift_set_i,
    input coef_set_t [         1:0] table_i,
    input logic                     win_valid_i,
    input lane_col_t [ WinCols-1:0] win_i,
    input logic                     eq_valid_i,
    input eq_beat_t                 eq_beat_i,
    input seg_hdr_t                 eq_hdr_i
);

  coef_set_t gold_coef;
  coef_set_t gate_coef;

  srdc_eq_lms u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ctx_i        (ctx_i),
      .shift_valid_i(shift_valid_i),
      .shift_meta_i (shift_meta_i),
      .shift_set_i  (shift_set_i),
      .table_i      (table_i),
      .win_valid_i  (win_valid_i),
      .win_i        (win_i),
      .eq_valid_i   (eq_valid_i),
      .eq_beat_i    (eq_beat_i),
      .eq_hdr_i     (eq_hdr_i),
      .coef_o       (gold_coef)
  );

  srdc_eq_lms_mutant u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ctx_i        (ctx_i),
      .shift_valid_i(shift_valid_i),
      .shift_meta_i (shift_meta_i),
      .shift_set_i  (shift_set_i),
      .table_i      (table_i),
      .win_valid_i  (win_valid_i),
      .win_i        (win_i),
      .eq_valid_i   (eq_valid_i),
      .eq_beat_i    (eq_beat_i),
      .eq_hdr_i     (eq_hdr_i),
      .coef_o       (gate_coef)
  );

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @* if (init_q) assume (!rst_ni);

  // The datapath registers have no reset. Both copies start from the same arbitrary contents,
  // because a difference there would not come from the mutant.
  always @* begin
    if (init_q) begin
      assume (u_gold.work_q == u_gate.work_q);
      assume (u_gold.slot_q == u_gate.slot_q);
      assume (u_gold.window_update_q == u_gate.window_update_q);
      assume (u_gold.window_num_q == u_gate.window_num_q);
      assume (u_gold.window_epoch_q == u_gate.window_epoch_q);
      assume (u_gold.side_q == u_gate.side_q);
      assume (u_gold.l1_side_q == u_gate.l1_side_q);
      assume (u_gold.l1_y_q == u_gate.l1_y_q);
      assume (u_gold.l1_isi_q == u_gate.l1_isi_q);
      assume (u_gold.l1_h0_q == u_gate.l1_h0_q);
      assume (u_gold.l1_ncol_q == u_gate.l1_ncol_q);
      assume (u_gold.l1_sos_q == u_gate.l1_sos_q);
      assume (u_gold.l1_conv_q == u_gate.l1_conv_q);
      assume (u_gold.l1_init_q == u_gate.l1_init_q);
      assume (u_gold.l2_side_q == u_gate.l2_side_q);
      assume (u_gold.l2_y_q == u_gate.l2_y_q);
      assume (u_gold.l2_isi_q == u_gate.l2_isi_q);
      assume (u_gold.l2_h0_q == u_gate.l2_h0_q);
      assume (u_gold.l2_above_q == u_gate.l2_above_q);
      assume (u_gold.l2_ncol_q == u_gate.l2_ncol_q);
      assume (u_gold.l2_sos_q == u_gate.l2_sos_q);
      assume (u_gold.l2_conv_q == u_gate.l2_conv_q);
      assume (u_gold.l2_init_q == u_gate.l2_init_q);
      assume (u_gold.l3_side_q == u_gate.l3_side_q);
      assume (u_gold.l3_y_q == u_gate.l3_y_q);
      assume (u_gold.l3_isi_q == u_gate.l3_isi_q);
      assume (u_gold.l3_h0_q == u_gate.l3_h0_q);
      assume (u_gold.l3_state_q == u_gate.l3_state_q);
      assume (u_gold.l3_dec_q == u_gate.l3_dec_q);
      assume (u_gold.l3_ncol_q == u_gate.l3_ncol_q);
      assume (u_gold.l3_conv_q == u_gate.l3_conv_q);
      assume (u_gold.l4_side_q == u_gate.l4_side_q);
      assume (u_gold.l4_err_sign_q == u_gate.l4_err_sign_q);
    end
  end

  // Clocks since reset, held at three
  logic [1:0] cycle_q;

  // The first beat into the window after a reset or a flush is the sos beat of a sector's first
  // segment, because a flush ends every sector in flight.
  logic shift_beat;
  logic fresh_q;

  assign shift_beat = shift_valid_i && !shift_meta_i.hdr.empty;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else if (flush_i) begin
      fresh_q <= 1'b1;
    end else if (shift_beat) begin
      fresh_q <= 1'b0;
    end
  end

`ifndef DROP_FIRST_SOS
  always @*
    if (rst_ni && fresh_q && shift_beat)
      assume (shift_meta_i.sos && shift_meta_i.hdr.first);
`endif

  // M33 needs no beat in the window in the first two clocks after reset. The sequencing needs a
  // sector record, a segment wait and a token register first, so the earliest beat comes in
  // the fifth clock.
`ifdef MUTANT_M33
`ifndef CONTROL
  always @* if (rst_ni && cycle_q < 2'd2) assume (!shift_beat);
`endif
`endif

  // The FIR's first output beat after a reset or a flush is that sos beat
  logic eq_fresh_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_fresh_q <= 1'b1;
    end else if (flush_i) begin
      eq_fresh_q <= 1'b1;
    end else if (u_gold.side_valid_q[4]) begin
      eq_fresh_q <= 1'b0;
    end
  end

  always @* if (rst_ni && eq_fresh_q && u_gold.side_valid_q[4]) assume (eq_beat_i.sos);

  // Whether a beat has reached each late stage since reset
  logic l3_loaded_q;
  logic l4_loaded_q;
  logic synced_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q     <= '0;
      l3_loaded_q <= 1'b0;
      l4_loaded_q <= 1'b0;
      synced_q    <= 1'b0;
    end else begin
      if (cycle_q != 2'd3) cycle_q <= cycle_q + 1'b1;
      if (u_gold.l2_valid_q) l3_loaded_q <= 1'b1;
      if (u_gold.l3_valid_q) l4_loaded_q <= 1'b1;
      if (u_gold.l2_valid_q) synced_q <= 1'b1;
    end
  end

  // Invariants for the induction. A stray valid flag may only show in its own clock after reset,
  // and a stray update only in slots that the first beat clears before any of them is applied.
  logic valid_match;
  logic pipe_match;
  logic slot_match;
  logic fresh_empty;
  logic first_beat_sos;

  // Stages that a stray flag reaches
  logic late_valid_match;
  logic late_match;

`ifdef MUTANT_M33
  assign late_valid_match =
      (u_gold.l2_valid_q == u_gate.l2_valid_q || cycle_q == 2'd0) &&
      (u_gold.l3_valid_q == u_gate.l3_valid_q || cycle_q == 2'd1) &&
      (u_gold.l4_valid_q == u_gate.l4_valid_q || cycle_q == 2'd2);

  assign late_match =
      (u_gold.slice_state_q == u_gate.slice_state_q || !synced_q) &&
      (!l3_loaded_q ||
       u_gold.l3_side_q == u_gate.l3_side_q && u_gold.l3_y_q == u_gate.l3_y_q &&
       u_gold.l3_isi_q == u_gate.l3_isi_q && u_gold.l3_h0_q == u_gate.l3_h0_q &&
       u_gold.l3_state_q == u_gate.l3_state_q && u_gold.l3_dec_q == u_gate.l3_dec_q &&
       u_gold.l3_ncol_q == u_gate.l3_ncol_q && u_gold.l3_conv_q == u_gate.l3_conv_q) &&
      (!l4_loaded_q ||
       u_gold.l4_side_q == u_gate.l4_side_q && u_gold.l4_err_sign_q == u_gate.l4_err_sign_q);
`else
  assign late_valid_match =
      u_gold.l2_valid_q == u_gate.l2_valid_q && u_gold.l3_valid_q == u_gate.l3_valid_q &&
      (u_gold.l4_valid_q == u_gate.l4_valid_q || cycle_q == 2'd0);

  assign late_match =
      u_gold.slice_state_q == u_gate.slice_state_q && u_gold.l3_side_q == u_gate.l3_side_q &&
      u_gold.l3_y_q == u_gate.l3_y_q && u_gold.l3_isi_q == u_gate.l3_isi_q &&
      u_gold.l3_h0_q == u_gate.l3_h0_q && u_gold.l3_state_q == u_gate.l3_state_q &&
      u_gold.l3_dec_q == u_gate.l3_dec_q && u_gold.l3_ncol_q == u_gate.l3_ncol_q &&
      u_gold.l3_conv_q == u_gate.l3_conv_q && u_gold.l4_side_q == u_gate.l4_side_q &&
      u_gold.l4_err_sign_q == u_gate.l4_err_sign_q;
`endif

  assign valid_match =
      u_gold.window_valid_q == u_gate.window_valid_q &&
      u_gold.side_valid_q == u_gate.side_valid_q && u_gold.l1_valid_q == u_gate.l1_valid_q &&
      late_valid_match &&
      (cycle_q == 2'd3 || u_gold.side_valid_q[4:1] == '0 && !u_gold.l1_valid_q &&
       !u_gold.l2_valid_q && !u_gold.l3_valid_q && !u_gold.l4_valid_q && !l3_loaded_q &&
       !l4_loaded_q && !synced_q) &&
      (cycle_q > 2'd1 || !u_gold.side_valid_q[0]) &&
      (cycle_q != 2'd0 || fresh_q && !u_gold.window_valid_q);

`ifdef MUTANT_M33
  logic gap_fresh;

  assign gap_fresh = cycle_q == 2'd3 || fresh_q;
`endif

  assign pipe_match =
      u_gold.last_bank_q == u_gate.last_bank_q && u_gold.stream_beat_q == u_gate.stream_beat_q &&
      u_gold.num_q == u_gate.num_q && u_gold.epoch_q == u_gate.epoch_q &&
      u_gold.work_q == u_gate.work_q && u_gold.window_update_q == u_gate.window_update_q &&
      u_gold.window_num_q == u_gate.window_num_q &&
      u_gold.window_epoch_q == u_gate.window_epoch_q && u_gold.side_q == u_gate.side_q &&
      u_gold.l1_side_q == u_gate.l1_side_q && u_gold.l1_y_q == u_gate.l1_y_q &&
      u_gold.l1_isi_q == u_gate.l1_isi_q && u_gold.l1_h0_q == u_gate.l1_h0_q &&
      u_gold.l1_ncol_q == u_gate.l1_ncol_q && u_gold.l1_sos_q == u_gate.l1_sos_q &&
      u_gold.l1_conv_q == u_gate.l1_conv_q && u_gold.l1_init_q == u_gate.l1_init_q &&
      u_gold.l2_side_q == u_gate.l2_side_q && u_gold.l2_y_q == u_gate.l2_y_q &&
      u_gold.l2_isi_q == u_gate.l2_isi_q && u_gold.l2_h0_q == u_gate.l2_h0_q &&
      u_gold.l2_above_q == u_gate.l2_above_q && u_gold.l2_ncol_q == u_gate.l2_ncol_q &&
      u_gold.l2_sos_q == u_gate.l2_sos_q && u_gold.l2_conv_q == u_gate.l2_conv_q &&
      u_gold.l2_init_q == u_gate.l2_init_q &&
      late_match &&
      (l3_loaded_q || !u_gold.l3_valid_q) && (l4_loaded_q || !u_gold.l4_valid_q);

  always_comb begin
    slot_match = u_gold.slot_valid_q == u_gate.slot_valid_q ||
        (fresh_q && u_gold.slot_valid_q == '0);
    for (int n = 0; n < LmsDelay; n++) begin
      slot_match &= !u_gold.slot_valid_q[n] || u_gold.slot_q[n] == u_gate.slot_q[n];
    end
  end

  assign fresh_empty = !fresh_q || !u_gold.window_valid_q && u_gold.side_valid_q == '0 &&
      !u_gold.l1_valid_q && !u_gold.l2_valid_q && !u_gold.l3_valid_q && !u_gold.l4_valid_q &&
      u_gold.slot_valid_q == '0;

  assign first_beat_sos = synced_q || (eq_fresh_q ? !u_gold.l1_valid_q && !u_gold.l2_valid_q :
      u_gold.l1_valid_q && u_gold.l1_sos_q && !u_gold.l2_valid_q ||
      u_gold.l2_valid_q && u_gold.l2_sos_q);

  // Checked from the first clock on, since under reset both copies show their reset values.
  // A control run drops one assumption and keeps only the output checks. It also compares the
  // working copy at full precision, because one stray update moves it by at most four of its
  // six fraction bits and takes many beats to reach coef_o.
  always @* begin
    coef_equal : assert (gold_coef == gate_coef);
`ifdef CONTROL
    work_equal : assert (u_gold.work_q == u_gate.work_q);
`else
    valid_equal : assert (valid_match);
    pipe_equal : assert (pipe_match);
    slot_equal : assert (slot_match);
    fresh_pipe_empty : assert (fresh_empty);
    first_beat_is_sos : assert (first_beat_sos);
`ifdef MUTANT_M33
    gap_keeps_fresh : assert (gap_fresh);
`endif
`endif
  end

endmodule
