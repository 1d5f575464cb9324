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

  // Pipeline stages, counted in registers after the column is taken
  localparam int unsigned StageCand = 3;
  localparam int unsigned StageAcs = 4;
  localparam int unsigned StagePm = 5;
  localparam int unsigned StageDm = 6;
  localparam int unsigned StageOut = 9;

  if (StageOut + 1 >= BlockLen) begin : gen_latency_check
    $error("srdc_engine keeps one header register, so its latency must stay below a slot");
  end

  typedef struct packed {
    logic step;
    logic pad;
    logic step0;
    logic step1;
    logic last;
    logic erase;
    logic conv;
  } ctl_t;

  // Slot schedule
  //
  // Each block of 64 steps fills one slot of the survivor memory. A segment may
  // start only when the step count is a multiple of 64. Real steps go out one
  // per column taken and a gap inside a segment sends nothing. After the last
  // column of a segment, and whenever no segment is open, a pad step goes out on
  // every clock, so the count always reaches the next slot boundary and the
  // tracebacks keep moving while the engine waits.
  //
  // No block starts, in a segment or at its start, while the soft-output unit
  // has no output area to promise it. The promise is counted when the block's
  // first step reaches the soft-output unit, about ten clocks later, and block
  // starts are at least a slot apart, so the room we register a clock early
  // already counts the block before.
  logic                    in_seg_q;
  logic                    ready_q;
  logic                    second_q;
  logic     [SlotPosW-1:0] slot_pos_q;
  seg_hdr_t                hdr_q;

  logic                    take;
  logic                    start;
  logic                    step;
  logic                    in_seg_d;
  logic     [SlotPosW-1:0] slot_pos_d;
  ctl_t                    ctl_d;

  assign take  = col_valid_i && ready_q;
  assign start = take && !in_seg_q;
  assign step  = take || !in_seg_q;

  always_comb begin
    in_seg_d   = in_seg_q;
    slot_pos_d = slot_pos_q;
    if (take) begin
      in_seg_d = !col_eos_i;
    end
    if (step) begin
      slot_pos_d = slot_pos_q + 1'b1;
    end
  end

  always_comb begin
    ctl_d.step  = step;
    ctl_d.pad   = !take;
    ctl_d.step0 = start;
    ctl_d.step1 = take && in_seg_q && second_q;
    ctl_d.last  = take && col_eos_i;
    ctl_d.erase = take && col_i.erase;
    ctl_d.conv  = take && (start ? hdr_i.conv : hdr_q.conv);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seg_q   <= 1'b0;
      ready_q    <= 1'b0;
      second_q   <= 1'b0;
      slot_pos_q <= '0;
    end else if (flush_i) begin
      in_seg_q   <= 1'b0;
      ready_q    <= 1'b1;
      second_q   <= 1'b0;
      slot_pos_q <= '0;
    end else begin
      in_seg_q   <= in_seg_d;
      ready_q    <= (slot_pos_d == '0) ? blk_room_i : in_seg_d;
      slot_pos_q <= slot_pos_d;
      if (take) begin
        second_q <= start;
      end
    end
  end

  // The header is read again at step 0 of the ACS and at the output. Segments
  // start at least one slot apart and the pipeline is shorter than a slot, so
  // one register is enough.
  always_ff @(posedge clk_i) begin
    if (start) begin
      hdr_q <= hdr_i;
    end
  end

  // Step control pipeline
  ctl_t ctl_q[StageOut+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i <= StageOut; i++) begin
        ctl_q[i] <= '0;
      end
    end else if (flush_i) begin
      for (int i = 0; i <= StageOut; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_d;
      for (int i = 1; i <= StageOut; i++) begin
        ctl_q[i] <= ctl_q[i-1];
      end
    end
  end

  // Branch-metric pipeline
  logic signed [BaseW-1:0] base[NumTracks][NumStates][NumChoices] [2];
  logic signed [TermW-1:0] m2  [NumTracks][NumStates][         2];

  srdc_engine_bm u_bm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (take),
      .in_col_i   (col_i),
      .in_target_i(start ? hdr_i.target : hdr_q.target),
      .in_step0_i (start),
      .base_o     (base),
      .m2_o       (m2)
  );

  // Add compare select
  logic [PmW-1:0] pm  [NumStates];
  logic [    1:0] dec [NumStates];
  logic [    1:0] rdec[NumStates];
  logic [DmW-1:0] dm  [NumStates];

  srdc_engine_acs u_acs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .base_i      (base),
      .m2_i        (m2),
      .cand_early_i(ctl_q[StageCand].step0 || ctl_q[StageCand].step1),
      .cand_erase_i(ctl_q[StageCand].erase),
      .cand_conv_i (ctl_q[StageCand].conv),
      .acs_valid_i (ctl_q[StageAcs].step && !ctl_q[StageAcs].pad),
      .acs_step0_i (ctl_q[StageAcs].step0),
      .acs_conv_i  (ctl_q[StageAcs].conv),
      .init_first_i(hdr_q.first),
      .init_state_i(hdr_q.init_state),
      .pm_o        (pm),
      .dec_o       (dec),
      .rdec_o      (rdec),
      .dm_o        (dm)
  );

  // Best state after each step
  srdc_engine_best u_best (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pm_i  (pm),
      .conv_i(ctl_q[StagePm].conv),
      .best_o(stp_best_o)
  );

  // Align the row with the best state
  localparam int unsigned DecDelay = StageOut - StagePm;
  localparam int unsigned DmDelay = StageOut - StageDm;

  logic [    1:0] dec_pipe_q [DecDelay][NumStates];
  logic [    1:0] rdec_pipe_q[ DmDelay][NumStates];
  logic [DmW-1:0] dm_pipe_q  [ DmDelay][NumStates];

  always_ff @(posedge clk_i) begin
    dec_pipe_q[0]  <= dec;
    rdec_pipe_q[0] <= rdec;
    dm_pipe_q[0]   <= dm;
    for (int i = 1; i < DecDelay; i++) begin
      dec_pipe_q[i] <= dec_pipe_q[i-1];
    end
    for (int i = 1; i < DmDelay; i++) begin
      rdec_pipe_q[i] <= rdec_pipe_q[i-1];
      dm_pipe_q[i]   <= dm_pipe_q[i-1];
    end
  end

  always_comb begin
    for (int s = 0; s < NumStates; s++) begin
      stp_row_o[s].dec  = dec_pipe_q[DecDelay-1][s];
      stp_row_o[s].rdec = rdec_pipe_q[DmDelay-1][s];
      stp_row_o[s].dm   = dm_pipe_q[DmDelay-1][s];
    end
  end

  assign col_ready_o = ready_q;
  assign stp_valid_o = ctl_q[StageOut].step;
  assign stp_pad_o   = ctl_q[StageOut].pad;
  assign stp_first_o = ctl_q[StageOut].step0;
  assign stp_last_o  = ctl_q[StageOut].last;
  assign stp_erase_o = ctl_q[StageOut].erase;
  assign stp_hdr_o   = hdr_q;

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
  `SRDC_ASSERT_KNOWN(ColValidKnown, col_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(ColHeldUntilTaken, col_valid_i && !col_ready_o && !flush_i |=> col_valid_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(ColStableUntilTaken, col_valid_i && !col_ready_o && !flush_i |=> $stable
                                    ({col_i, col_sos_i, col_eos_i}), clk_i, rst_ni)
  `SRDC_ASSERT(SegmentOpensWithSos, take && !in_seg_q |-> col_sos_i, clk_i, rst_ni)
  `SRDC_ASSERT(NoSosInsideSegment, take && in_seg_q |-> !col_sos_i, clk_i, rst_ni)
  `SRDC_ASSERT(StartOnSlotBoundary, start |-> slot_pos_q == '0, clk_i, rst_ni)

  // Step stream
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

  `SRDC_COVER(CoverBackToBack, start && $past(take && col_eos_i), clk_i, rst_ni)
  `SRDC_COVER(CoverGapInSegment, in_seg_q && !take, clk_i, rst_ni)
  `SRDC_COVER(CoverBlockWaitsForRoom, in_seg_q && col_valid_i && slot_pos_q == '0 && !ready_q,
              clk_i, rst_ni)
  `SRDC_COVER(CoverStartWaitsForSlot, col_valid_i && col_sos_i && !in_seg_q && !ready_q, clk_i,
              rst_ni)
  `SRDC_COVER(CoverErasedStep, stp_valid_o && stp_erase_o, clk_i, rst_ni)
  `SRDC_COVER(CoverSingleColumnSegment, start && col_eos_i, clk_i, rst_ni)

endmodule
