// Soft-output unit of one engine. The step stream is written into four survivor
// banks, one 64-step slot per bank in turn, and two traceback units take
// alternate blocks. A block is traced in the slot after its successor was written
// to reach the ML path, then decoded in reverse in the next slot while sixteen
// competitor tracers give each column its reliability.
module srdc_sova
  import srdc_pkg::*;
#(
    localparam int unsigned ColW = $clog2(BlockLen),
    localparam int unsigned BlkNcolW = ColW + 1,
    localparam int unsigned ObAddrW = 8,
    localparam int unsigned ObWordW = ColsPerBeat * NumTracks * 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                     stp_valid_i,
    input logic                     stp_pad_i,
    input surv_t    [NumStates-1:0] stp_row_i,
    input logic                     stp_erase_i,
    input logic     [   StateW-1:0] stp_best_i,
    input logic                     stp_first_i,
    input seg_hdr_t                 stp_hdr_i,
    input logic                     stp_last_i,

    input  logic               ob_re_i,
    input  logic [ObAddrW-1:0] ob_raddr_i,
    output logic [ObWordW-1:0] ob_rdata_o,

    output logic                ob_blk_done_o,
    output logic [BlkNcolW-1:0] ob_blk_ncol_o,
    output logic                ob_blk_seg_last_o,
    input  logic                ob_blk_read_i,
    output logic                ob_room_o,
    output logic                overrun_o
);
  `include "srdc_assert.svh"

  localparam int unsigned SurvBanks = 4;
  localparam int unsigned SurvBankW = $clog2(SurvBanks);
  localparam int unsigned RowBits = NumStates * $bits(surv_t);
  localparam int unsigned Units = 2;
  localparam int unsigned BlkIdxW = 5;
  localparam logic [ColW-1:0] LastRow = ColW'(BlockLen - 1);
  localparam int unsigned BodyBlocks = SegBody / BlockLen;
  localparam int unsigned WarmupBlocks = SegWarmup / BlockLen;
  localparam int unsigned MaxBlocks = SegMaxCols / BlockLen;
  localparam int unsigned ObAreas = (1 << ObAddrW) / (BlockLen / ColsPerBeat);
  localparam int unsigned ClaimW = $clog2(ObAreas) + 2;

  // Slot schedule
  logic [ColW-1:0] row_q;
  logic [SurvBankW-1:0] slot_q;
  logic slot_start;
  logic real_step;

  assign slot_start = stp_valid_i && (row_q == '0);
  assign real_step  = stp_valid_i && !stp_pad_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q  <= '0;
      slot_q <= '0;
    end else if (flush_i) begin
      row_q  <= '0;
      slot_q <= '0;
    end else if (stp_valid_i) begin
      row_q <= row_q + 1'b1;
      if (row_q == LastRow) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // Segment context
  logic in_seg_q;
  logic seg_first_q;
  logic seg_conv_q;
  logic [LlrShiftW-1:0] seg_shift_q;
  logic [BlkIdxW-1:0] blk_idx_q;
  logic seg_first;
  logic seg_conv;
  logic [LlrShiftW-1:0] seg_shift;
  logic [BlkIdxW-1:0] blk_idx;
  logic blk_body;
  logic blk_body_end;

  assign seg_first = stp_first_i ? stp_hdr_i.first : seg_first_q;
  assign seg_conv  = stp_first_i ? stp_hdr_i.conv : seg_conv_q;
  assign seg_shift = stp_first_i ? stp_hdr_i.llr_shift : seg_shift_q;
  assign blk_idx   = stp_first_i ? '0 : blk_idx_q + 1'b1;

  // The body is the 16 blocks after the warm-up block, which a first segment lacks
  always_comb begin
    if (seg_first) begin
      blk_body     = blk_idx < BlkIdxW'(BodyBlocks);
      blk_body_end = blk_idx == BlkIdxW'(BodyBlocks - 1);
    end else begin
      blk_body     = (blk_idx >= BlkIdxW'(WarmupBlocks)) &&
                     (blk_idx < BlkIdxW'(WarmupBlocks + BodyBlocks));
      blk_body_end = blk_idx == BlkIdxW'(WarmupBlocks + BodyBlocks - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seg_q    <= 1'b0;
      seg_first_q <= 1'b0;
      seg_conv_q  <= 1'b0;
      seg_shift_q <= '0;
      blk_idx_q   <= '0;
    end else if (flush_i) begin
      in_seg_q    <= 1'b0;
      seg_first_q <= 1'b0;
      seg_conv_q  <= 1'b0;
      seg_shift_q <= '0;
      blk_idx_q   <= '0;
    end else if (real_step) begin
      in_seg_q    <= !stp_last_i;
      seg_first_q <= seg_first;
      seg_conv_q  <= seg_conv;
      seg_shift_q <= seg_shift;
      if (row_q == '0) begin
        blk_idx_q <= blk_idx;
      end
    end
  end

  // Block records beside the banks
  logic [SurvBanks-1:0]                blk_real_q;
  logic [SurvBanks-1:0]                blk_body_q;
  logic [SurvBanks-1:0]                blk_body_end_q;
  logic [SurvBanks-1:0]                blk_seg_last_q;
  logic [SurvBanks-1:0]                blk_conv_q;
  logic [SurvBanks-1:0][LlrShiftW-1:0] blk_shift_q;
  logic [SurvBanks-1:0][     ColW-1:0] blk_last_row_q;
  logic [SurvBanks-1:0][   StateW-1:0] blk_best_q;
  logic [SurvBanks-1:0][ BlockLen-1:0] blk_erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_real_q     <= '0;
      blk_body_q     <= '0;
      blk_body_end_q <= '0;
      blk_seg_last_q <= '0;
      blk_conv_q     <= '0;
      blk_shift_q    <= '0;
      blk_last_row_q <= '0;
      blk_best_q     <= '0;
    end else if (flush_i) begin
      blk_real_q     <= '0;
      blk_seg_last_q <= '0;
    end else if (stp_valid_i) begin
      if (row_q == '0) begin
        blk_real_q[slot_q]     <= !stp_pad_i;
        blk_body_q[slot_q]     <= blk_body;
        blk_body_end_q[slot_q] <= blk_body_end;
        blk_conv_q[slot_q]     <= seg_conv;
        blk_shift_q[slot_q]    <= seg_shift;
        blk_seg_last_q[slot_q] <= 1'b0;
        blk_last_row_q[slot_q] <= LastRow;
      end
      if (!stp_pad_i && stp_last_i) begin
        blk_seg_last_q[slot_q] <= 1'b1;
        blk_last_row_q[slot_q] <= row_q;
      end
      if (!stp_pad_i && (stp_last_i || row_q == LastRow)) begin
        blk_best_q[slot_q] <= stp_best_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (real_step) begin
      blk_erase_q[slot_q][row_q] <= stp_erase_i;
    end
  end

  // Roles in this slot. With the ACS on bank n, the unit of parity n traces
  // block n-2 through bank n-1 to find the ML path, and the other decodes
  // block n-3 from bank n-3.
  logic [SurvBankW-1:0] seek_bank;
  logic [SurvBankW-1:0] seek_block;
  logic [SurvBankW-1:0] decode_bank;
  logic seek_unit;
  logic decode_unit;
  logic seek_active;
  logic decode_active;
  logic decode_load;
  logic [ColW-1:0] decode_start_row;
  logic [ColW-1:0] trace_row;
  logic seek_issue;
  logic seek_load;
  logic decode_issue;
  logic decode_load_now;

  assign seek_bank = slot_q - 2'd1;
  assign seek_block = slot_q - 2'd2;
  assign decode_bank = slot_q - 2'd3;
  assign seek_unit = slot_q[0];
  assign decode_unit = !slot_q[0];

  assign seek_active = blk_real_q[seek_block] && blk_body_q[seek_block] &&
                       !blk_seg_last_q[seek_block];
  assign decode_active = blk_real_q[decode_bank] && blk_body_q[decode_bank];
  assign decode_load = blk_seg_last_q[decode_bank];
  assign decode_start_row = decode_load ? blk_last_row_q[decode_bank] : LastRow;

  // Both tracers walk down the slot while the ACS walks up it
  assign trace_row = ~row_q;

  assign seek_issue = stp_valid_i && seek_active && (trace_row <= blk_last_row_q[seek_bank]);
  assign seek_load = seek_issue && (trace_row == blk_last_row_q[seek_bank]);
  assign decode_issue = stp_valid_i && decode_active && (trace_row <= decode_start_row);
  assign decode_load_now = decode_issue && decode_load && (trace_row == decode_start_row);

  // Survivor banks
  logic [SurvBanks-1:0] bank_write;
  logic [SurvBanks-1:0] bank_seek;
  logic [SurvBanks-1:0] bank_decode;
  logic [SurvBanks-1:0][RowBits-1:0] bank_rdata;

  for (genvar j = 0; j < SurvBanks; j++) begin : g_bank
    assign bank_write[j]  = real_step && (slot_q == SurvBankW'(j));
    assign bank_seek[j]   = seek_issue && (seek_bank == SurvBankW'(j));
    assign bank_decode[j] = decode_issue && (decode_bank == SurvBankW'(j));

    srdc_ram_1p #(
        .Depth(BlockLen),
        .Width(RowBits)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_write[j] || bank_seek[j] || bank_decode[j]),
        .we_i   (bank_write[j]),
        .addr_i (bank_write[j] ? row_q : trace_row),
        .wdata_i(stp_row_i),
        .rdata_o(bank_rdata[j])
    );

    `SRDC_ASSERT(OneAgentPerBank, $onehot0({bank_write[j], bank_seek[j], bank_decode[j]}), clk_i,
                 rst_ni)
  end

  // Read data goes to the unit that asked for it
  logic [Units-1:0] rd_valid_q;
  logic [Units-1:0][SurvBankW-1:0] rd_bank_q;
  logic [Units-1:0] unit_issue;
  logic [Units-1:0] unit_load;
  logic [Units-1:0][StateW-1:0] unit_load_state;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      if (seek_unit == 1'(u)) begin
        unit_issue[u] = seek_issue;
        unit_load[u]  = seek_load;
      end else begin
        unit_issue[u] = decode_issue;
        unit_load[u]  = decode_load_now;
      end
    end
    unit_load_state = '0;
    unit_load_state[seek_unit] = blk_best_q[seek_bank];
    unit_load_state[decode_unit] = blk_best_q[decode_bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_bank_q  <= '0;
    end else if (flush_i) begin
      rd_valid_q <= '0;
      rd_bank_q  <= '0;
    end else begin
      rd_valid_q <= unit_issue;
      rd_bank_q[seek_unit] <= seek_bank;
      rd_bank_q[decode_unit] <= decode_bank;
    end
  end

  logic [Units-1:0][StateW-1:0] ml_state;
  logic [Units-1:0][SovaWindow-1:0] competitor_valid;
  logic [Units-1:0][SovaWindow-1:0][StateW-1:0] competitor_state;
  logic [Units-1:0][SovaWindow-1:0][DmW-1:0] competitor_delta;

  for (genvar u = 0; u < Units; u++) begin : g_unit
    srdc_traceback u_traceback (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .flush_i           (flush_i),
        .load_i            (unit_load[u]),
        .load_state_i      (unit_load_state[u]),
        .row_valid_i       (rd_valid_q[u]),
        .row_i             (bank_rdata[rd_bank_q[u]]),
        .ml_state_o        (ml_state[u]),
        .competitor_valid_o(competitor_valid[u]),
        .competitor_state_o(competitor_state[u]),
        .competitor_delta_o(competitor_delta[u])
    );
  end

  // Decoded column side information, one clock behind the issue
  localparam int unsigned SideW = ColW + BlkNcolW + 3;

  logic                 col_valid_q;
  logic                 col_unit_q;
  logic                 col_erase_q;
  logic                 col_conv_q;
  logic [LlrShiftW-1:0] col_shift_q;
  logic [     ColW-1:0] col_index_q;
  logic                 col_first_q;
  logic                 col_last_q;
  logic [ BlkNcolW-1:0] col_ncol_q;
  logic                 col_seg_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
    end else if (flush_i) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= decode_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_issue) begin
      col_unit_q     <= decode_unit;
      col_erase_q    <= blk_erase_q[decode_bank][trace_row];
      col_conv_q     <= blk_conv_q[decode_bank];
      col_shift_q    <= blk_shift_q[decode_bank];
      col_index_q    <= trace_row;
      col_first_q    <= trace_row == decode_start_row;
      col_last_q     <= trace_row == '0;
      col_ncol_q     <= BlkNcolW'(decode_start_row) + 1'b1;
      col_seg_last_q <= blk_body_end_q[decode_bank] || blk_seg_last_q[decode_bank];
    end
  end

  // Reliability and LLR bytes
  logic                      rel_valid;
  out_byte_t [NumTracks-1:0] rel_bytes;
  logic      [     ColW-1:0] rel_index;
  logic                      rel_first;
  logic                      rel_last;
  logic      [ BlkNcolW-1:0] rel_ncol;
  logic                      rel_seg_last;

  srdc_sova_rel #(
      .SideW(SideW)
  ) u_rel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .valid_i           (col_valid_q),
      .ml_state_i        (ml_state[col_unit_q]),
      .competitor_valid_i(competitor_valid[col_unit_q]),
      .competitor_state_i(competitor_state[col_unit_q]),
      .competitor_delta_i(competitor_delta[col_unit_q]),
      .erase_i           (col_erase_q),
      .conv_i            (col_conv_q),
      .llr_shift_i       (col_shift_q),
      .side_i            ({col_index_q, col_first_q, col_last_q, col_ncol_q, col_seg_last_q}),
      .valid_o           (rel_valid),
      .bytes_o           (rel_bytes),
      .side_o            ({rel_index, rel_first, rel_last, rel_ncol, rel_seg_last})
  );

  // Output buffer
  srdc_sova_obuf u_obuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .col_valid_i      (rel_valid),
      .col_bytes_i      (rel_bytes),
      .col_index_i      (rel_index),
      .col_first_i      (rel_first),
      .col_last_i       (rel_last),
      .blk_ncol_i       (rel_ncol),
      .blk_seg_last_i   (rel_seg_last),
      .ob_re_i          (ob_re_i),
      .ob_raddr_i       (ob_raddr_i),
      .ob_rdata_o       (ob_rdata_o),
      .ob_blk_done_o    (ob_blk_done_o),
      .ob_blk_ncol_o    (ob_blk_ncol_o),
      .ob_blk_seg_last_o(ob_blk_seg_last_o),
      .ob_blk_read_i    (ob_blk_read_i),
      .overrun_o        (overrun_o)
  );

  // Output areas promised to body blocks that have entered the banks and are not yet read. The
  // engine starts a block only while one is left, so the buffer never meets a block without room.
  logic [ClaimW-1:0] claimed_q;
  logic claim;

  assign claim = real_step && (row_q == '0) && blk_body;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else if (flush_i) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= claimed_q + ClaimW'(claim) - ClaimW'(ob_blk_read_i);
    end
  end

  assign ob_room_o = 32'(claimed_q) < ObAreas;

  // Header fields that only the engine and the reassembly need
  logic unused_hdr;
  assign unused_hdr = ^{stp_hdr_i.empty, stp_hdr_i.has_slot, stp_hdr_i.slot, stp_hdr_i.tag,
                        stp_hdr_i.status, stp_hdr_i.seg_idx, stp_hdr_i.init_state,
                        stp_hdr_i.bank, stp_hdr_i.target};

  // Step stream and bank ownership
  logic slot_padded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_padded_q <= 1'b0;
    end else if (flush_i) begin
      slot_padded_q <= 1'b0;
    end else if (stp_valid_i) begin
      slot_padded_q <= (row_q != LastRow) && (stp_pad_i || (slot_padded_q && row_q != '0));
    end
  end

  // A unit decodes from where its own search left off, and a bank is
  // given up only once the body block in it has been decoded
  logic [Units-1:0] sought_q;
  logic [SurvBanks-1:0] decoded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sought_q  <= '0;
      decoded_q <= '0;
    end else if (flush_i) begin
      sought_q  <= '0;
      decoded_q <= '0;
    end else begin
      if (seek_issue) begin
        sought_q[seek_unit] <= trace_row == '0;
      end
      if (decode_issue) begin
        sought_q[decode_unit] <= 1'b0;
      end
      if (slot_start) begin
        decoded_q[slot_q] <= 1'b0;
      end
      if (decode_issue && trace_row == '0) begin
        decoded_q[decode_bank] <= 1'b1;
      end
    end
  end

  `SRDC_ASSERT_KNOWN(StepValidKnown, stp_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(FirstAtSlotStart, stp_valid_i && stp_first_i |-> !stp_pad_i && row_q == '0, clk_i,
               rst_ni)
  `SRDC_ASSERT(FirstOutsideSegment, real_step && stp_first_i |-> !in_seg_q, clk_i, rst_ni)
  `SRDC_ASSERT(RealStepInSegment, real_step && !stp_first_i |-> in_seg_q, clk_i, rst_ni)
  `SRDC_ASSERT(NoRealStepAfterPad, real_step && row_q != '0 |-> !slot_padded_q, clk_i, rst_ni)
  `SRDC_ASSERT(SegmentLength, real_step && row_q == '0 |-> blk_idx < BlkIdxW'(MaxBlocks), clk_i,
               rst_ni)
  `SRDC_ASSERT(AcsAvoidsSeekBank, real_step && seek_active |-> slot_q != seek_bank, clk_i, rst_ni)
  `SRDC_ASSERT(AcsAvoidsDecodeBank, real_step && decode_active |-> slot_q != decode_bank, clk_i,
               rst_ni)
  `SRDC_ASSERT(AcsAvoidsTracedBlock, real_step && seek_active |-> slot_q != seek_block, clk_i,
               rst_ni)
  `SRDC_ASSERT(DecodeAfterSeek,
               decode_issue && !decode_load && trace_row == LastRow |-> sought_q[decode_unit],
               clk_i, rst_ni)
  `SRDC_ASSERT(ClaimsNoWrap, claim |-> claimed_q != '1, clk_i, rst_ni)
  `SRDC_ASSERT(ReadOfClaimedBlock, ob_blk_read_i |-> claimed_q != '0, clk_i, rst_ni)
  `SRDC_ASSERT(BankFreedAfterDecode,
               slot_start && blk_real_q[slot_q] && blk_body_q[slot_q] |-> decoded_q[slot_q], clk_i,
               rst_ni)
endmodule
