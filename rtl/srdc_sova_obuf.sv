// Engine output buffer with word assembly and block bookkeeping
module srdc_sova_obuf
  import srdc_pkg::*;
#(
    localparam int unsigned ColW = $clog2(BlockLen),
    localparam int unsigned BlkNcolW = ColW + 1,
    localparam int unsigned ObWords = 256,
    localparam int unsigned ObAddrW = $clog2(ObWords),
    localparam int unsigned ObWordW = ColsPerBeat * NumTracks * 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                      col_valid_i,
    input out_byte_t [NumTracks-1:0] col_bytes_i,
    input logic      [     ColW-1:0] col_index_i,
    input logic                      col_first_i,
    input logic                      col_last_i,
    input logic      [ BlkNcolW-1:0] blk_ncol_i,
    input logic                      blk_seg_last_i,

    input  logic               ob_re_i,
    input  logic [ObAddrW-1:0] ob_raddr_i,
    output logic [ObWordW-1:0] ob_rdata_o,

    output logic                ob_blk_done_o,
    output logic [BlkNcolW-1:0] ob_blk_ncol_o,
    output logic                ob_blk_seg_last_o,
    input  logic                ob_blk_read_i,
    output logic                overrun_o
);
  `include "srdc_assert.svh"

  localparam int unsigned WordsPerBlock = BlockLen / ColsPerBeat;
  localparam int unsigned Areas = ObWords / WordsPerBlock;
  localparam int unsigned AreaW = $clog2(Areas);
  localparam int unsigned PosW = $clog2(ColsPerBeat);
  localparam int unsigned ColBitsW = NumTracks * 8;
  localparam int unsigned CountW = AreaW + 2;

  // Word assembly, columns arrive highest first
  logic [PosW-1:0] position;
  logic [ObWordW-1:0] word_q;
  logic [ObWordW-1:0] word_asm;
  logic word_done;

  assign position  = col_index_i[PosW-1:0];
  assign word_done = col_valid_i && (position == '0);

  always_comb begin
    word_asm = word_q;
    word_asm[ColBitsW*position+:ColBitsW] = col_bytes_i;
  end

  logic [AreaW-1:0] area_q;
  logic wr_en_q;
  logic drop_q, dropping;
  logic block_start, overrun_d;
  logic [ObAddrW-1:0] wr_addr_q;
  logic [ObWordW-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      area_q  <= '0;
      wr_en_q <= 1'b0;
      drop_q  <= 1'b0;
    end else if (flush_i) begin
      word_q  <= '0;
      area_q  <= '0;
      wr_en_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      wr_en_q <= word_done && !dropping;
      if (block_start) begin
        drop_q <= overrun_d;
      end
      if (col_valid_i) begin
        word_q <= word_done ? '0 : word_asm;
      end
      if (col_valid_i && col_last_i) begin
        area_q <= area_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_done) begin
      wr_addr_q <= {area_q, col_index_i[ColW-1:PosW]};
      wr_data_q <= word_asm;
    end
  end

  srdc_ram_1r1w #(
      .Depth(ObWords),
      .Width(ObWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en_q),
      .waddr_i(wr_addr_q),
      .wdata_i(wr_data_q),
      .re_i   (ob_re_i),
      .raddr_i(ob_raddr_i),
      .rdata_o(ob_rdata_o)
  );

  // Block done, one clock after its last word is written so a read right away sees it
  logic                done_wr_q;
  logic                done_q;
  logic [BlkNcolW-1:0] done_wr_ncol_q;
  logic                done_wr_seg_last_q;
  logic [BlkNcolW-1:0] done_ncol_q;
  logic                done_seg_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wr_q <= 1'b0;
      done_q    <= 1'b0;
    end else if (flush_i) begin
      done_wr_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      done_wr_q <= col_valid_i && col_last_i;
      done_q    <= done_wr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_valid_i && col_last_i) begin
      done_wr_ncol_q     <= blk_ncol_i;
      done_wr_seg_last_q <= blk_seg_last_i;
    end
    if (done_wr_q) begin
      done_ncol_q     <= done_wr_ncol_q;
      done_seg_last_q <= done_wr_seg_last_q;
    end
  end

  assign ob_blk_done_o     = done_q;
  assign ob_blk_ncol_o     = done_ncol_q;
  assign ob_blk_seg_last_o = done_seg_last_q;

  // Areas in use and blocks ready to read
  logic [CountW-1:0] filled_q;
  logic [CountW-1:0] ready_q;
  logic [CountW-1:0] filled_after_read;
  logic overrun_q;

  assign block_start = col_valid_i && col_first_i;
  assign filled_after_read = filled_q - CountW'(ob_blk_read_i);
  assign overrun_d = block_start && (filled_after_read >= CountW'(Areas));

  // A block that starts with every area unread is not written. The unread areas keep their data
  // and no word is read in the clock it is written, which the RAM macros leave undefined. The
  // reader still gets the block, with stale data, and overrun_o reports it.
  assign dropping = block_start ? overrun_d : drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q  <= '0;
      ready_q   <= '0;
      overrun_q <= 1'b0;
    end else if (flush_i) begin
      filled_q  <= '0;
      ready_q   <= '0;
      overrun_q <= 1'b0;
    end else begin
      filled_q  <= filled_after_read + CountW'(block_start);
      ready_q   <= ready_q + CountW'(done_q) - CountW'(ob_blk_read_i);
      overrun_q <= overrun_d;
    end
  end

  assign overrun_o = overrun_q;

  // Column order inside a block
  logic [ColW-1:0] prev_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_index_q <= '0;
    end else if (col_valid_i) begin
      prev_index_q <= col_index_i;
    end
  end

  `SRDC_ASSERT(ColumnsDescend, col_valid_i && !col_first_i |-> col_index_i == prev_index_q - 1'b1,
               clk_i, rst_ni)
  `SRDC_ASSERT(LastIsColumnZero, col_valid_i && col_last_i |-> col_index_i == '0, clk_i, rst_ni)
  `SRDC_ASSERT(FirstMatchesCount,
               col_valid_i && col_first_i |-> BlkNcolW'(col_index_i) + 1'b1 == blk_ncol_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(WordClearAtBlockStart, block_start |-> word_q == '0, clk_i, rst_ni)
  `SRDC_ASSERT(ReadOnlyDoneBlocks, ob_blk_read_i |-> ready_q != '0, clk_i, rst_ni)
  `SRDC_ASSERT(AreaFreeOnWrite, wr_en_q |-> !drop_q, clk_i, rst_ni)
  `SRDC_ASSERT(NoReadOfWrittenWord, wr_en_q && ob_re_i |-> ob_raddr_i != wr_addr_q, clk_i, rst_ni)
  `SRDC_ASSERT(FilledBound, filled_q > CountW'(Areas) |-> drop_q, clk_i, rst_ni)
  `SRDC_ASSERT(FilledNoWrap, block_start |-> filled_after_read != '1, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(ReadEnableKnown, ob_re_i, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(BlockReadKnown, ob_blk_read_i, clk_i, rst_ni)

endmodule
