// Step schedule and control pipeline of one engine.
//
// Columns are taken one per clock while the output area has room, and every
// clock without a segment sends a pad step so that each block of 64 steps fills
// one survivor slot. The flags of every step then travel down a fixed pipeline
// to the candidate, ACS, metric and output stages.
module srdc_engine_ctl
  import srdc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    // Output area free for a block started now
    input  logic                     blk_room_i,
    // Column handshake
    input  logic                     col_valid_i,
    output logic                     col_ready_o,
    input  logic                     col_sos_i,
    input  logic                     col_eos_i,
    input  logic                     col_erase_i,
    input  seg_hdr_t                 hdr_i,
    // Column taken, and the start of a segment
    output logic                     take_o,
    output logic                     start_o,
    // Header of the open segment
    output seg_hdr_t                 hdr_o,
    // Targets for the branch metrics, the new ones with the first column
    output target_t  [NumTracks-1:0] target_o,
    // Candidate stage
    output logic                     cand_early_o,
    output logic                     cand_step0_o,
    output logic     [NumTracks-1:0] cand_zero_o,
    // ACS stage
    output logic                     acs_valid_o,
    output logic                     acs_conv_o,
    // Metric stage
    output logic                     pm_conv_o,
    // Output stage
    output logic                     out_step_o,
    output logic                     out_pad_o,
    output logic                     out_first_o,
    output logic                     out_last_o,
    output logic                     out_erase_o
);
  `include "srdc_assert.svh"

  localparam int unsigned SlotPosW = $clog2(BlockLen);

  if (EngStageOut + 1 >= BlockLen) begin : gen_latency_check
    $error("srdc_engine_ctl keeps one header register, so its latency must stay below a slot");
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
  // A segment may start only when the step count is a multiple of 64. Real
  // steps go out one per column taken and a gap inside a segment sends nothing.
  // After the last column of a segment, and whenever no segment is open, a pad
  // step goes out on every clock, so the count always reaches the next slot
  // boundary and the tracebacks keep moving while the engine waits.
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
    ctl_d.erase = take && col_erase_i;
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

  // The header is read again at the candidate stage of step 0 and at the
  // output. Segments start at least one slot apart and the pipeline is shorter
  // than a slot, so one register is enough.
  always_ff @(posedge clk_i) begin
    if (start) begin
      hdr_q <= hdr_i;
    end
  end

  // Step control pipeline
  ctl_t ctl_q[EngStageOut+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i <= EngStageOut; i++) begin
        ctl_q[i] <= '0;
      end
    end else if (flush_i) begin
      for (int i = 0; i <= EngStageOut; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_d;
      for (int i = 1; i <= EngStageOut; i++) begin
        ctl_q[i] <= ctl_q[i-1];
      end
    end
  end

  assign col_ready_o  = ready_q;
  assign take_o       = take;
  assign start_o      = start;
  assign hdr_o        = hdr_q;

  assign cand_early_o = ctl_q[EngStageCand].step0 || ctl_q[EngStageCand].step1;
  assign cand_step0_o = ctl_q[EngStageCand].step0;
  assign target_o     = start ? hdr_i.target : hdr_q.target;

  // Erased steps get zero squares, and conventional steps zero on track 1
  for (genvar t = 0; t < NumTracks; t++) begin : g_zero
    assign cand_zero_o[t] = ctl_q[EngStageCand].erase || (ctl_q[EngStageCand].conv && (t == 1));
  end
  assign acs_valid_o = ctl_q[EngStageAcs].step && !ctl_q[EngStageAcs].pad;
  assign acs_conv_o  = ctl_q[EngStageAcs].conv;
  assign pm_conv_o   = ctl_q[EngStagePm].conv;
  assign out_step_o  = ctl_q[EngStageOut].step;
  assign out_pad_o   = ctl_q[EngStageOut].pad;
  assign out_first_o = ctl_q[EngStageOut].step0;
  assign out_last_o  = ctl_q[EngStageOut].last;
  assign out_erase_o = ctl_q[EngStageOut].erase;

  // Column handshake
  `SRDC_ASSERT_KNOWN(ColValidKnown, col_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(SegmentOpensWithSos, take && !in_seg_q |-> col_sos_i, clk_i, rst_ni)
  `SRDC_ASSERT(NoSosInsideSegment, take && in_seg_q |-> !col_sos_i, clk_i, rst_ni)
  `SRDC_ASSERT(StartOnSlotBoundary, start |-> slot_pos_q == '0, clk_i, rst_ni)

  `SRDC_COVER(CoverBackToBack, start && $past(take && col_eos_i), clk_i, rst_ni)
  `SRDC_COVER(CoverGapInSegment, in_seg_q && !take, clk_i, rst_ni)
  `SRDC_COVER(CoverBlockWaitsForRoom, in_seg_q && col_valid_i && slot_pos_q == '0 && !ready_q,
              clk_i, rst_ni)
  `SRDC_COVER(CoverStartWaitsForSlot, col_valid_i && col_sos_i && !in_seg_q && !ready_q, clk_i,
              rst_ni)
  `SRDC_COVER(CoverSingleColumnSegment, start && col_eos_i, clk_i, rst_ni)

endmodule
