// In-order reassembly of decoded segments into output beats.
// We follow the dispatch-order FIFO. For a segment record we wait for each of
// its body blocks to be decoded by the record's engine, read the block back a
// word per clock and push every word as one beat, and an empty-sector record
// becomes a single TKEEP-zero TLAST beat. Nothing here waits for the output
// FIFO except a TLAST when the reserve is exhausted.
module srdc_reassembly
  import srdc_pkg::*;
#(
    parameter int unsigned BlockFifoDepth = 16,
    localparam int unsigned ObAddrW = 8,
    localparam int unsigned ObDataW = AxisDataW,
    localparam int unsigned AreaW = 4,
    localparam int unsigned WordW = 4,
    localparam int unsigned BlkNcolW = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Dispatch-order FIFO head
    input  logic      rec_valid_i,
    // The first-segment flag of a record is not needed to walk its body
    /* verilator lint_off UNUSEDSIGNAL */
    input  dispatch_t rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      rec_pop_o,

    // Engine output buffers
    input  logic [NumEngines-1:0]               ob_blk_done_i,
    input  logic [NumEngines-1:0][BlkNcolW-1:0] ob_blk_ncol_i,
    input  logic [NumEngines-1:0]               ob_blk_seg_last_i,
    output logic [NumEngines-1:0]               ob_re_o,
    output logic [NumEngines-1:0][ ObAddrW-1:0] ob_raddr_o,
    input  logic [NumEngines-1:0][ ObDataW-1:0] ob_rdata_i,
    output logic [NumEngines-1:0]               ob_blk_read_o,

    // Beats to the output FIFO
    output logic                    push_o,
    output logic    [AxisDataW-1:0] push_data_o,
    output logic    [AxisKeepW-1:0] push_keep_o,
    output logic                    push_last_o,
    output logic    [     TagW-1:0] push_tag_o,
    output status_t                 push_status_o,
    output logic                    push_has_slot_o,
    output logic    [    SlotW-1:0] push_slot_o,
    input  logic                    close_ready_i
);
  `include "srdc_assert.svh"

  typedef struct packed {
    logic seg_last;
    logic [BlkNcolW-1:0] ncol;
  } blk_info_t;

  // Decoded blocks waiting per engine
  logic [NumEngines-1:0] blk_empty, blk_full, blk_pop;
  blk_info_t [NumEngines-1:0] blk_head;

  for (genvar e = 0; e < NumEngines; e++) begin : gen_blk_fifo
    srdc_fifo #(
        .T    (blk_info_t),
        .Depth(BlockFifoDepth)
    ) u_blk_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_i),
        .push_i (ob_blk_done_i[e]),
        .data_i ({ob_blk_seg_last_i[e], ob_blk_ncol_i[e]}),
        .full_o (blk_full[e]),
        .pop_i  (blk_pop[e]),
        .data_o (blk_head[e]),
        .empty_o(blk_empty[e]),
        // Only empty and full are needed
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Record walk
  logic started_q;
  logic [BodyLenW-1:0] col_left_q, col_left;
  logic [WordW-1:0] word_q;
  logic [NumEngines-1:0][AreaW-1:0] area_q;
  status_t status_acc_q;

  logic seg_rec, empty_rec;
  logic [EngineW-1:0] engine;
  logic last_word_seg, last_word_blk, seg_tlast;
  logic go_seg, go_empty;
  logic [NcolW-1:0] word_cols;

  assign seg_rec       = rec_valid_i && !rec_i.empty;
  assign empty_rec     = rec_valid_i && rec_i.empty;
  assign engine        = rec_i.engine;
  assign col_left      = started_q ? col_left_q : rec_i.body_len;
  assign last_word_seg = col_left <= BodyLenW'(ColsPerBeat);
  assign last_word_blk = (word_q == '1) || last_word_seg;
  assign seg_tlast     = rec_i.last && last_word_seg;
  assign word_cols     = last_word_seg ? NcolW'(col_left) : NcolW'(ColsPerBeat);

  assign go_seg        = seg_rec && !blk_empty[engine] && (!seg_tlast || close_ready_i);
  assign go_empty      = empty_rec && close_ready_i;
  assign rec_pop_o     = go_empty || (go_seg && last_word_seg);

  always_comb begin
    ob_re_o = '0;
    blk_pop = '0;
    for (int e = 0; e < NumEngines; e++) begin
      ob_raddr_o[e] = {area_q[e], word_q};
    end
    if (go_seg) begin
      ob_re_o[engine] = 1'b1;
      blk_pop[engine] = last_word_blk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      col_left_q    <= '0;
      word_q        <= '0;
      area_q        <= '0;
      status_acc_q  <= '0;
      ob_blk_read_o <= '0;
    end else if (flush_i) begin
      started_q     <= 1'b0;
      col_left_q    <= '0;
      word_q        <= '0;
      area_q        <= '0;
      status_acc_q  <= '0;
      ob_blk_read_o <= '0;
    end else begin
      ob_blk_read_o <= blk_pop;
      if (go_seg) begin
        started_q  <= !last_word_seg;
        col_left_q <= col_left - BodyLenW'(ColsPerBeat);
        word_q     <= last_word_blk ? '0 : word_q + 1'b1;
        if (last_word_blk) begin
          area_q[engine] <= area_q[engine] + 1'b1;
        end
        if (last_word_seg) begin
          status_acc_q <= rec_i.last ? '0 : status_acc_q | rec_i.status;
        end
      end
      if (go_empty) begin
        status_acc_q <= '0;
      end
    end
  end

  // Beat stage, aligned with the read data
  logic beat_valid_q, beat_empty_q, beat_conv_q, beat_last_q, beat_has_slot_q;
  logic [EngineW-1:0] beat_engine_q;
  logic [NcolW-1:0] beat_cols_q;
  logic [TagW-1:0] beat_tag_q;
  status_t beat_status_q;
  logic [SlotW-1:0] beat_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (flush_i) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= go_seg || go_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_engine_q   <= engine;
    beat_empty_q    <= go_empty;
    beat_conv_q     <= rec_i.conv;
    beat_cols_q     <= go_empty ? '0 : word_cols;
    beat_last_q     <= go_empty || seg_tlast;
    beat_tag_q      <= rec_i.tag;
    beat_status_q   <= (go_empty || seg_tlast) ? (status_acc_q | rec_i.status) : '0;
    beat_has_slot_q <= rec_i.has_slot;
    beat_slot_q     <= rec_i.slot;
  end

  // Byte 2i+t carries column i of track t
  logic [AxisKeepW-1:0] keep;
  logic [AxisDataW-1:0] byte_mask;

  always_comb begin
    for (int i = 0; i < ColsPerBeat; i++) begin
      keep[2*i]   = NcolW'(i) < beat_cols_q;
      keep[2*i+1] = (NcolW'(i) < beat_cols_q) && !beat_conv_q;
    end
    for (int b = 0; b < AxisKeepW; b++) begin
      byte_mask[8*b+:8] = {8{keep[b]}};
    end
  end

  assign push_o          = beat_valid_q;
  assign push_data_o     = ob_rdata_i[beat_engine_q] & byte_mask;
  assign push_keep_o     = keep;
  assign push_last_o     = beat_last_q;
  assign push_tag_o      = beat_tag_q;
  assign push_status_o   = beat_status_q;
  assign push_has_slot_o = beat_has_slot_q;
  assign push_slot_o     = beat_slot_q;

  // Records and blocks agree with what the engines decoded
  `SRDC_ASSERT(SegmentHasBody, seg_rec |-> rec_i.body_len != '0, clk_i, rst_ni)
  `SRDC_ASSERT(BodyAtMostOneSegment, seg_rec |-> 32'(rec_i.body_len) <= SegBody, clk_i, rst_ni)
  `SRDC_ASSERT(
      BlockLengthMatches,
      go_seg && word_q == '0 |-> 32'(blk_head[engine].ncol) == ((32'(col_left) >= BlockLen) ? BlockLen : 32'(col_left)),
      clk_i, rst_ni)
  `SRDC_ASSERT(BlockSegLastMatches,
               go_seg && word_q == '0 |-> blk_head[engine].seg_last == (32'(col_left) <= BlockLen),
               clk_i, rst_ni)
  `SRDC_ASSERT(OneReaderAtATime, $onehot0(ob_re_o), clk_i, rst_ni)
  `SRDC_ASSERT(EmptyBeatHasNoData, push_o && beat_empty_q |-> push_keep_o == '0, clk_i, rst_ni)
  `SRDC_ASSERT(DataBeatHasData, push_o && !beat_empty_q |-> push_keep_o != '0, clk_i, rst_ni)

  // Exactly one TLAST for every record that ends a sector, pushed the clock after its pop
  `SRDC_ASSERT(TlastFollowsClosingRecord,
               rec_pop_o && (rec_i.last || rec_i.empty) |=> push_o && push_last_o, clk_i, rst_ni)
  `SRDC_ASSERT(TlastOnlyFromClosingRecord, push_o && push_last_o |-> $past
                                           (rec_pop_o && (rec_i.last || rec_i.empty)), clk_i,
               rst_ni)

  `SRDC_ASSERT(BlockFifoNoOverflow, (ob_blk_done_i & blk_full) == '0, clk_i, rst_ni)

  `SRDC_COVER(CoverCloseWait, (empty_rec || (seg_rec && seg_tlast)) && !close_ready_i, clk_i,
              rst_ni)

endmodule
