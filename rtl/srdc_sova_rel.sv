// SOVA reliability and LLR bytes of one traced column, three clocks deep
module srdc_sova_rel
  import srdc_pkg::*;
#(
    parameter int unsigned SideW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                              valid_i,
    input logic [    StateW-1:0]             ml_state_i,
    input logic [SovaWindow-1:0]             competitor_valid_i,
    input logic [SovaWindow-1:0][StateW-1:0] competitor_state_i,
    input logic [SovaWindow-1:0][   DmW-1:0] competitor_delta_i,
    input logic                              erase_i,
    input logic                              conv_i,
    input logic [ LlrShiftW-1:0]             llr_shift_i,
    input logic [     SideW-1:0]             side_i,

    output logic                      valid_o,
    output out_byte_t [NumTracks-1:0] bytes_o,
    output logic      [    SideW-1:0] side_o
);
  `include "srdc_assert.svh"

  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = SovaWindow / Groups;
  localparam logic [DmW-1:0] RelMax = '1;
  localparam logic [LlrW-1:0] QMax = LlrW'(LlrMax);

  typedef logic [DmW-1:0] rel_t;

  function automatic rel_t min2(rel_t a, rel_t b);
    return (b < a) ? b : a;
  endfunction

  // Candidates of competitors that disagree with the ML path
  rel_t [NumTracks-1:0][SovaWindow-1:0] candidate;
  rel_t [NumTracks-1:0][Groups-1:0] group_min;

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int k = 0; k < SovaWindow; k++) begin
        candidate[t][k] = (competitor_valid_i[k] && (competitor_state_i[k][t] != ml_state_i[t])) ?
            competitor_delta_i[k] : RelMax;
      end
    end
  end

  // First half of the minimum tree
  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int g = 0; g < Groups; g++) begin
        group_min[t][g] = min2(
          min2(
            candidate[t][GroupSize*g], candidate[t][GroupSize*g+1]
          ),
          min2(
            candidate[t][GroupSize*g+2], candidate[t][GroupSize*g+3])
        );
      end
    end
  end

  logic                             stage1_valid_q;
  rel_t [NumTracks-1:0][Groups-1:0] stage1_min_q;
  logic [NumTracks-1:0]             stage1_hard_q;
  logic                             stage1_erase_q;
  logic                             stage1_conv_q;
  logic [LlrShiftW-1:0]             stage1_shift_q;
  logic [    SideW-1:0]             stage1_side_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage1_min_q   <= group_min;
      stage1_hard_q  <= ml_state_i[NumTracks-1:0];
      stage1_erase_q <= erase_i;
      stage1_conv_q  <= conv_i;
      stage1_shift_q <= llr_shift_i;
      stage1_side_q  <= side_i;
    end
  end

  // Second half of the minimum tree
  rel_t [NumTracks-1:0] rel;

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      rel[t] = min2(min2(stage1_min_q[t][0], stage1_min_q[t][1]),
                    min2(stage1_min_q[t][2], stage1_min_q[t][3]));
    end
  end

  logic                 stage2_valid_q;
  rel_t [NumTracks-1:0] stage2_rel_q;
  logic [NumTracks-1:0] stage2_hard_q;
  logic                 stage2_erase_q;
  logic                 stage2_conv_q;
  logic [LlrShiftW-1:0] stage2_shift_q;
  logic [    SideW-1:0] stage2_side_q;

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_rel_q   <= rel;
      stage2_hard_q  <= stage1_hard_q;
      stage2_erase_q <= stage1_erase_q;
      stage2_conv_q  <= stage1_conv_q;
      stage2_shift_q <= stage1_shift_q;
      stage2_side_q  <= stage1_side_q;
    end
  end

  // Quantize to the output bytes
  out_byte_t [NumTracks-1:0] out_bytes;

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      rel_t shifted;
      logic [LlrW-1:0] magnitude;
      shifted = stage2_rel_q[t] >> stage2_shift_q;
      magnitude = (shifted > rel_t'(QMax)) ? QMax : shifted[LlrW-1:0];
      out_bytes[t].hard = stage2_hard_q[t];
      out_bytes[t].erase = stage2_erase_q;
      if (stage2_erase_q) begin
        out_bytes[t].llr = '0;
      end else if (stage2_hard_q[t]) begin
        out_bytes[t].llr = magnitude;
      end else begin
        out_bytes[t].llr = -magnitude;
      end
    end
    if (stage2_conv_q) begin
      out_bytes[1] = '0;
    end
  end

  out_byte_t [NumTracks-1:0] stage3_bytes_q;
  logic                      stage3_valid_q;
  logic      [    SideW-1:0] stage3_side_q;

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      stage3_bytes_q <= out_bytes;
      stage3_side_q  <= stage2_side_q;
    end
  end

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else if (flush_i) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
    end
  end

  assign valid_o = stage3_valid_q;
  assign bytes_o = stage3_bytes_q;
  assign side_o  = stage3_side_q;

  `SRDC_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(ConvTrackOneQuiet, valid_i && conv_i |-> ml_state_i[1] == 1'b0, clk_i, rst_ni)

endmodule
