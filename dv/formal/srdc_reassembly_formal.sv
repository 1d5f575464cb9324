// Closing-beat promises of srdc_reassembly to the output FIFO
module srdc_reassembly_formal
  import srdc_pkg::*;
#(
    parameter int unsigned BlockFifoDepth = 2
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic                                      rec_valid_i,
    input dispatch_t                                 rec_i,
    input logic      [NumEngines-1:0]                ob_blk_done_i,
    input logic      [NumEngines-1:0][          6:0] ob_blk_ncol_i,
    input logic      [NumEngines-1:0]                ob_blk_seg_last_i,
    input logic      [NumEngines-1:0][AxisDataW-1:0] ob_rdata_i,
    input logic                                      close_ready_i
);
  `include "srdc_formal.svh"

  logic rec_pop;
  logic [NumEngines-1:0] ob_re;
  logic [NumEngines-1:0][7:0] ob_raddr;
  logic [NumEngines-1:0] ob_blk_read;
  logic push;
  logic [AxisDataW-1:0] push_data;
  logic [AxisKeepW-1:0] push_keep;
  logic push_last;
  logic [TagW-1:0] push_tag;
  status_t push_status;
  logic push_has_slot;
  logic [SlotW-1:0] push_slot;

  srdc_reassembly #(
      .BlockFifoDepth(BlockFifoDepth)
  ) u_reassembly (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_pop_o        (rec_pop),
      .ob_blk_done_i    (ob_blk_done_i),
      .ob_blk_ncol_i    (ob_blk_ncol_i),
      .ob_blk_seg_last_i(ob_blk_seg_last_i),
      .ob_re_o          (ob_re),
      .ob_raddr_o       (ob_raddr),
      .ob_rdata_i       (ob_rdata_i),
      .ob_blk_read_o    (ob_blk_read),
      .push_o           (push),
      .push_data_o      (push_data),
      .push_keep_o      (push_keep),
      .push_last_o      (push_last),
      .push_tag_o       (push_tag),
      .push_status_o    (push_status),
      .push_has_slot_o  (push_has_slot),
      .push_slot_o      (push_slot),
      .close_ready_i    (close_ready_i)
  );

  `FORMAL_START(clk_i, rst_ni)

  // What the dispatch FIFO promises
  // Its head holds until popped, a segment record has a body, and an empty-sector record never
  // falls between the segments of one sector.
  logic rec_valid_q, rec_pop_q, sector_open_q;
  dispatch_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_pop_q <= 1'b0;
      rec_q <= '0;
      sector_open_q <= 1'b0;
    end else if (flush_i) begin
      rec_valid_q <= 1'b0;
      rec_pop_q <= 1'b0;
      sector_open_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_i;
      rec_pop_q <= rec_pop;
      rec_q <= rec_i;
      if (rec_pop) sector_open_q <= !rec_i.empty && !rec_i.last;
    end
  end

  `FORMAL_ASSUME(HeadHeld, !rec_valid_q || rec_pop_q || (rec_valid_i && rec_i == rec_q), clk_i,
                 rst_ni)
  `FORMAL_ASSUME(SegmentHasBody, !rec_valid_i || rec_i.empty || rec_i.body_len != '0, clk_i, rst_ni)
  // The control run drops the last promise, and an empty beat must then land inside a packet
`ifndef CONTROL
  `FORMAL_ASSUME(EmptyBetweenSectors, !(rec_valid_i && rec_i.empty) || !sector_open_q, clk_i,
                 rst_ni)
`endif

  // Packet state of the pushed beats, as the output FIFO sees it
  logic close_ready_q, in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else if (flush_i) begin
      close_ready_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else begin
      close_ready_q <= close_ready_i;
      if (push) in_packet_q <= !push_last;
    end
  end

  // The output FIFO proofs assume exactly these three
  `FORMAL_ASSERT(CloseDecidedOnReady, !(push && push_last) || close_ready_q, clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyBeatCloses, !push || push_keep != '0 || push_last, clk_i, rst_ni)
  `FORMAL_ASSERT(EmptyBeatOutsidePacket, !push || push_keep != '0 || !in_packet_q, clk_i, rst_ni)

  // The packet is open after the pending beat exactly while a sector is open or a segment is
  // being walked. This makes the proof inductive.
  logic open_after_beat;

  assign open_after_beat = u_reassembly.beat_valid_q ? !u_reassembly.beat_last_q : in_packet_q;

  `FORMAL_ASSERT(WalkOnHeldSegment,
                 !u_reassembly.started_q || (rec_valid_q && !rec_pop_q && !rec_q.empty), clk_i,
                 rst_ni)
  `FORMAL_ASSERT(WalkHasColumns, !u_reassembly.started_q || u_reassembly.col_left_q != '0, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(PacketMatchesRecords,
                 open_after_beat == (sector_open_q || u_reassembly.started_q), clk_i, rst_ni)

`ifdef ORDER
  // Words of each record in dispatch order
  // We count the columns read for the head record and, per engine, the finished blocks and the
  // words read in the open block. Each read must take the next word of the record's own engine,
  // each block must be handed back when its last word is read, the record must be popped with
  // its last word, and each beat must carry the columns, data and fields of the word read the
  // clock before. Records leave only from the head, so their words follow dispatch order.
  localparam int unsigned BlockWords = BlockLen / ColsPerBeat;

  logic [BodyLenW-1:0] cols_done_q, cols_left;
  logic [NumEngines-1:0][3:0] blocks_q, words_q;
  logic [NumEngines-1:0] block_end_q;
  logic reading, last_word, block_end;
  logic [EngineW-1:0] read_engine;
  logic [  NcolW-1:0] read_cols;

  always_comb begin
    read_engine = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (ob_re[e]) read_engine = EngineW'(e);
    end
  end

  assign reading   = ob_re != '0;
  assign cols_left = rec_i.body_len - cols_done_q;
  assign last_word = cols_left <= BodyLenW'(ColsPerBeat);
  assign block_end = last_word || 32'(words_q[read_engine]) == BlockWords - 1;
  assign read_cols = last_word ? NcolW'(cols_left) : NcolW'(ColsPerBeat);

  // What the beat of the word read in this clock must carry
  logic beat_due_q, beat_close_q, beat_conv_q;
  logic [NcolW-1:0] beat_cols_q;
  logic [EngineW-1:0] beat_engine_q;
  logic [TagW-1:0] beat_tag_q;
  logic beat_has_slot_q;
  logic [SlotW-1:0] beat_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_done_q <= '0;
      blocks_q    <= '0;
      words_q     <= '0;
      block_end_q <= '0;
      beat_due_q  <= 1'b0;
    end else if (flush_i) begin
      cols_done_q <= '0;
      blocks_q    <= '0;
      words_q     <= '0;
      block_end_q <= '0;
      beat_due_q  <= 1'b0;
    end else begin
      block_end_q <= '0;
      if (reading) begin
        cols_done_q <= last_word ? '0 : cols_done_q + BodyLenW'(ColsPerBeat);
        if (block_end) begin
          words_q[read_engine]     <= '0;
          blocks_q[read_engine]    <= blocks_q[read_engine] + 1'b1;
          block_end_q[read_engine] <= 1'b1;
        end else begin
          words_q[read_engine] <= words_q[read_engine] + 1'b1;
        end
      end
      beat_due_q <= reading || (rec_pop && rec_i.empty);
    end
  end

  always_ff @(posedge clk_i) begin
    beat_close_q    <= !reading || (rec_i.last && last_word);
    beat_cols_q     <= reading ? read_cols : '0;
    beat_engine_q   <= read_engine;
    beat_conv_q     <= rec_i.conv;
    beat_tag_q      <= rec_i.tag;
    beat_has_slot_q <= rec_i.has_slot;
    beat_slot_q     <= rec_i.slot;
  end

  // Reads
  `FORMAL_ASSERT(ReadHeadRecord,
                 !reading || (rec_valid_i && !rec_i.empty && rec_i.engine == read_engine), clk_i,
                 rst_ni)
  `FORMAL_ASSERT(ReadNextWord,
                 !reading || ob_raddr[read_engine] == {blocks_q[read_engine], words_q[read_engine]},
                 clk_i, rst_ni)
  `FORMAL_ASSERT(ReadInsideRecord, !reading || cols_done_q < rec_i.body_len, clk_i, rst_ni)
  `FORMAL_ASSERT(BlockHandedBack, ob_blk_read == block_end_q, clk_i, rst_ni)
`ifndef CONTROL_ORDER
  `FORMAL_ASSERT(PopWithLastWord, !(rec_pop && !rec_i.empty) || (reading && last_word), clk_i,
                 rst_ni)
`else
  // Control run: a record is expected to end one word later than it does
  `FORMAL_ASSERT(PopWithLastWord, !(rec_pop && !rec_i.empty) || (reading && cols_left <= 0), clk_i,
                 rst_ni)
`endif
  `FORMAL_ASSERT(WalkEndsWithPop, !(reading && last_word) || rec_pop, clk_i, rst_ni)

  // Beats
  logic [AxisKeepW-1:0] due_keep;
  logic [AxisDataW-1:0] due_data;

  always_comb begin
    for (int i = 0; i < ColsPerBeat; i++) begin
      due_keep[2*i]   = NcolW'(i) < beat_cols_q;
      due_keep[2*i+1] = (NcolW'(i) < beat_cols_q) && !beat_conv_q;
    end
    for (int b = 0; b < AxisKeepW; b++) begin
      due_data[8*b+:8] = due_keep[b] ? ob_rdata_i[beat_engine_q][8*b+:8] : 8'h00;
    end
  end

  `FORMAL_ASSERT(BeatOnlyForWord, push == beat_due_q, clk_i, rst_ni)
  `FORMAL_ASSERT(
      BeatCarriesWord,
      !push || (push_keep == due_keep && push_last == beat_close_q && push_tag == beat_tag_q && push_has_slot == beat_has_slot_q && push_slot == beat_slot_q && push_data == due_data),
      clk_i, rst_ni)

  // Where the walk stands, for induction
  `FORMAL_ASSERT(
      WalkMatchesColumns,
      u_reassembly.started_q == (cols_done_q != '0) && (!u_reassembly.started_q || u_reassembly.col_left_q == cols_left),
      clk_i, rst_ni)
  `FORMAL_ASSERT(WalkInsideRecord, !u_reassembly.started_q || cols_done_q < rec_q.body_len, clk_i,
                 rst_ni)
  `FORMAL_ASSERT(AreasMatchBlocks, u_reassembly.area_q == blocks_q, clk_i, rst_ni)

  logic words_match;

  always_comb begin
    words_match = 1'b1;
    for (int e = 0; e < NumEngines; e++) begin
      if (u_reassembly.started_q && EngineW'(e) == rec_q.engine) begin
        words_match &= words_q[e] == u_reassembly.word_q;
      end else begin
        words_match &= words_q[e] == '0;
      end
    end
    words_match &= u_reassembly.started_q || u_reassembly.word_q == '0;
  end

  `FORMAL_ASSERT(WordsMatch, words_match, clk_i, rst_ni)
`endif

endmodule
