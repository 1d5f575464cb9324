// One Viterbi engine of the joint detector, one trellis step per clock.
//
// Columns are taken from the input buffer, turned into branch-metric candidates
// and run through the noise-predictive ACS. Every step leaves as one row of
// survivor choices, runner-up choices and metric differences, delayed by a fixed
// number of clocks so that it carries the best state after that same step.
module srdc_engine
  import srdc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    // Output area free for a block started now
    input  logic                     blk_room_i,
    // Columns from the engine input buffer
    input  logic                     col_valid_i,
    output logic                     col_ready_o,
    input  eq_col_t                  col_i,
    input  logic                     col_sos_i,
    input  seg_hdr_t                 hdr_i,
    input  logic                     col_eos_i,
    // Steps to the soft-output unit
    output logic                     stp_valid_o,
    output logic                     stp_pad_o,
    output surv_t    [NumStates-1:0] stp_row_o,
    output logic                     stp_erase_o,
    output logic     [   StateW-1:0] stp_best_o,
    output logic                     stp_first_o,
    output seg_hdr_t                 stp_hdr_o,
    output logic                     stp_last_o
);
  `include "srdc_assert.svh"

  localparam int unsigned NumChoices = 4;
  localparam int unsigned TermW = 10;
  localparam int unsigned BaseW = TermW + 1;
  localparam int unsigned SlotPosW = $clog2(BlockLen);

  // Schedule and step control
  logic                     take;
  logic                     start;
  seg_hdr_t                 hdr;
  logic                     cand_early;
  logic                     cand_step0;
  target_t  [NumTracks-1:0] target;
  logic     [NumTracks-1:0] cand_zero;
  logic                     acs_valid;
  logic                     acs_conv;
  logic                     pm_conv;

  srdc_engine_ctl u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .blk_room_i  (blk_room_i),
      .col_valid_i (col_valid_i),
      .col_ready_o (col_ready_o),
      .col_sos_i   (col_sos_i),
      .col_eos_i   (col_eos_i),
      .col_erase_i (col_i.erase),
      .hdr_i       (hdr_i),
      .take_o      (take),
      .start_o     (start),
      .hdr_o       (hdr),
      .cand_early_o(cand_early),
      .cand_step0_o(cand_step0),
      .target_o    (target),
      .cand_zero_o (cand_zero),
      .acs_valid_o (acs_valid),
      .acs_conv_o  (acs_conv),
      .pm_conv_o   (pm_conv),
      .out_step_o  (stp_valid_o),
      .out_pad_o   (stp_pad_o),
      .out_first_o (stp_first_o),
      .out_last_o  (stp_last_o),
      .out_erase_o (stp_erase_o)
  );

  assign stp_hdr_o = hdr;

  // Branch-metric pipeline per track
  logic signed [BaseW-1:0] base[NumTracks][NumStates][NumChoices] [2];
  logic signed [TermW-1:0] m2  [NumTracks][NumStates][         2];

  for (genvar t = 0; t < NumTracks; t++) begin : g_bm
    srdc_engine_bm #(
        .Track(t)
    ) u_bm (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (take),
        .in_y_i     ((t == 0) ? col_i.y0 : col_i.y1),
        .in_erase_i (col_i.erase),
        .in_target_i(target[t]),
        .in_step0_i (start),
        .base_o     (base[t]),
        .m2_o       (m2[t])
    );
  end

  // Candidate squares per track
  logic        [  SqW-1:0] square [NumTracks][NumStates] [NumChoices][2];
  logic signed [TermW-1:0] l2_cur [NumTracks][NumStates];
  logic signed [TermW-1:0] l2_prev[NumTracks][NumStates];

  for (genvar t = 0; t < NumTracks; t++) begin : g_cand
    srdc_engine_cand u_cand (
        .clk_i    (clk_i),
        .base_i   (base[t]),
        .l2_cur_i (l2_cur[t]),
        .l2_prev_i(l2_prev[t]),
        .early_i  (cand_early),
        .step_i   (acs_valid),
        .zero_i   (cand_zero[t]),
        .square_o (square[t])
    );
  end

  // Add compare select
  logic [       PmW-1:0] pm       [NumStates];
  logic [           1:0] dec      [NumStates];
  logic [       PmW-1:0] runner_pm[NumStates];
  logic [           1:0] acs_rdec [NumStates];
  logic [NumChoices-1:0] l2_hot   [NumStates];

  srdc_engine_acs u_acs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .square_i    (square),
      .init_load_i (cand_step0),
      .init_first_i(hdr.first),
      .init_state_i(hdr.init_state),
      .acs_valid_i (acs_valid),
      .acs_conv_i  (acs_conv),
      .pm_o        (pm),
      .dec_o       (dec),
      .runner_pm_o (runner_pm),
      .rdec_o      (acs_rdec),
      .l2_hot_o    (l2_hot)
  );

  // Lag-two terms for the next candidates
  srdc_engine_l2 u_l2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .m2_i       (m2),
      .acs_valid_i(acs_valid),
      .l2_hot_i   (l2_hot),
      .l2_cur_o   (l2_cur),
      .l2_prev_o  (l2_prev)
  );

  // Runner-up and its metric difference
  logic [    1:0] rdec[NumStates];
  logic [DmW-1:0] dm  [NumStates];

  srdc_engine_runner u_runner (
      .clk_i      (clk_i),
      .pm_i       (pm),
      .runner_pm_i(runner_pm),
      .rdec_i     (acs_rdec),
      .rdec_o     (rdec),
      .dm_o       (dm)
  );

  // Best state after each step, with the row aligned to it
  if (EngStageOut - EngStagePm != 4 || EngStageDm != EngStagePm + 1) begin : gen_stage_check
    $error("srdc_engine_best aligns the row for a four-clock search after the metric stage");
  end

  srdc_engine_best u_best (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pm_i  (pm),
      .conv_i(pm_conv),
      .dec_i (dec),
      .rdec_i(rdec),
      .dm_i  (dm),
      .best_o(stp_best_o),
      .row_o (stp_row_o)
  );

`ifndef SYNTHESIS
  // Slot position seen at the output, for the checks only
  logic [SlotPosW-1:0] out_pos_q;
  logic                out_in_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q    <= '0;
      out_in_seg_q <= 1'b0;
    end else if (flush_i) begin
      out_pos_q    <= '0;
      out_in_seg_q <= 1'b0;
    end else if (stp_valid_o) begin
      out_pos_q <= out_pos_q + 1'b1;
      if (stp_first_o) begin
        out_in_seg_q <= !stp_last_o;
      end else if (stp_last_o) begin
        out_in_seg_q <= 1'b0;
      end
    end
  end
`endif

  // Column handshake
  `SRDC_ASSERT(ColHeldUntilTaken, col_valid_i && !col_ready_o && !flush_i |=> col_valid_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(ColStableUntilTaken, col_valid_i && !col_ready_o && !flush_i |=> $stable
                                    ({col_i, col_sos_i, col_eos_i}), clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(StepValidKnown, stp_valid_o, clk_i, rst_ni)
  `SRDC_ASSERT(FirstStepOnSlotBoundary, stp_valid_o && stp_first_o |-> out_pos_q == '0, clk_i,
               rst_ni)
  `SRDC_ASSERT(NoPadInsideSegment, stp_valid_o && out_in_seg_q |-> !stp_pad_o, clk_i, rst_ni)
  `SRDC_ASSERT(PadHasNoFlags,
               stp_valid_o && stp_pad_o |-> !stp_first_o && !stp_last_o && !stp_erase_o, clk_i,
               rst_ni)
  `SRDC_ASSERT(
      PadsFillTheSlot,
      stp_valid_o && stp_last_o && (out_pos_q != '1) && !flush_i |=> stp_valid_o && stp_pad_o,
      clk_i, rst_ni)
  `SRDC_ASSERT(HeaderKnownAtFirst, stp_valid_o && stp_first_o |-> !$isunknown(stp_hdr_o), clk_i,
               rst_ni)

  `SRDC_COVER(CoverErasedStep, stp_valid_o && stp_erase_o, clk_i, rst_ni)

endmodule
