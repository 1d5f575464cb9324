// Engine input buffer: a circular buffer of beats written a beat per clock and
// read towards the engine a column per clock, with the headers of the segments
// it holds. A beat that finds the buffer full, and every later beat of its
// segment, is not written. We count those beats instead and write them as
// erased columns once space frees, so the engine still sees every segment at
// its full length and nothing unread is ever overwritten. To keep the order,
// segments that arrive while beats are still owed are counted the same way.
module srdc_engine_inbuf
  import srdc_pkg::*;
#(
    parameter int unsigned Beats = SegMaxCols / ColsPerBeat,
    parameter int unsigned HdrDepth = 4,
    parameter int unsigned LoadW = 16,
    localparam int unsigned AddrW = $clog2(Beats),
    localparam int unsigned FillW = $clog2(Beats + 1),
    localparam int unsigned FragBeatsW = $clog2(Beats + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Beats from the dispatch, ncol 1 to 4
    input  logic                       wr_valid_i,
    input  eq_col_t  [ColsPerBeat-1:0] wr_col_i,
    input  logic     [      NcolW-1:0] wr_ncol_i,
    input  logic                       wr_sos_i,
    input  logic                       wr_eos_i,
    output logic                       wr_overrun_o,
    input  logic                       hdr_push_i,
    input  seg_hdr_t                   hdr_i,
    output logic                       hdr_full_o,
    output logic     [      LoadW-1:0] load_o,

    // Columns to the engine
    output logic     col_valid_o,
    input  logic     col_ready_i,
    output eq_col_t  col_o,
    output logic     col_sos_o,
    output seg_hdr_t hdr_o,
    output logic     col_eos_o
);
  `include "srdc_assert.svh"

  localparam int unsigned WordW = 1 + 1 + NcolW + ColsPerBeat * $bits(eq_col_t);
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned ColIdxW = $clog2(ColsPerBeat);
  localparam int unsigned FragDepth = HdrDepth + 1;

  typedef struct packed {
    logic sos;
    logic eos;
    logic [NcolW-1:0] ncol;
    eq_col_t [ColsPerBeat-1:0] col;
  } word_t;

  // Beats owed as erasures, one entry per segment tail that did not fit
  typedef struct packed {
    logic sos;
    logic [FragBeatsW-1:0] beats;
    logic [NcolW-1:0] ncol;
  } frag_t;

  localparam eq_col_t ErasedCol = '{y1: '0, y0: '0, erase: 1'b1};

  // Write side
  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic [FillW-1:0] fill_q;
  logic has_room;
  logic in_debt;
  logic direct_write;
  logic owed_write;
  logic ram_we;
  logic ram_re;
  word_t ram_wdata;
  word_t ram_rdata;

  logic open_active_q;
  logic open_sos_q;
  logic [FragBeatsW-1:0] open_beats_q;
  logic frag_push;
  logic frag_pop;
  logic frag_empty;
  logic frag_full;
  frag_t frag_in;
  frag_t frag_head;
  logic [FragBeatsW-1:0] owed_idx_q;
  logic owed_last;

  assign has_room      = 32'(fill_q) < Beats;
  assign in_debt       = open_active_q || !frag_empty;
  assign direct_write  = wr_valid_i && !in_debt && has_room;
  assign wr_overrun_o  = wr_valid_i && !direct_write;

  // Open tail of the segment being dropped, closed by its last beat
  assign frag_push     = wr_overrun_o && wr_eos_i;
  assign frag_in.sos   = open_active_q ? open_sos_q : wr_sos_i;
  assign frag_in.beats = open_active_q ? open_beats_q + 1'b1 : FragBeatsW'(1);
  assign frag_in.ncol  = wr_ncol_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_active_q <= 1'b0;
      open_sos_q    <= 1'b0;
      open_beats_q  <= '0;
    end else if (flush_i) begin
      open_active_q <= 1'b0;
      open_sos_q    <= 1'b0;
      open_beats_q  <= '0;
    end else if (wr_overrun_o) begin
      open_active_q <= !wr_eos_i;
      open_sos_q    <= frag_in.sos;
      open_beats_q  <= frag_in.beats;
    end
  end

  srdc_fifo #(
      .T    (frag_t),
      .Depth(FragDepth)
  ) u_frag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (frag_push),
      .data_i (frag_in),
      .full_o (frag_full),
      .pop_i  (frag_pop),
      .data_o (frag_head),
      .empty_o(frag_empty),
      // Only empty and full are needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Owed beats go in as space frees, oldest segment first
  assign owed_write = !frag_empty && has_room;
  assign owed_last  = owed_idx_q == frag_head.beats - 1'b1;
  assign frag_pop   = owed_write && owed_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_idx_q <= '0;
    end else if (flush_i) begin
      owed_idx_q <= '0;
    end else if (owed_write) begin
      owed_idx_q <= owed_last ? '0 : owed_idx_q + 1'b1;
    end
  end

  always_comb begin
    if (owed_write) begin
      ram_wdata.sos  = frag_head.sos && (owed_idx_q == '0);
      ram_wdata.eos  = owed_last;
      ram_wdata.ncol = owed_last ? frag_head.ncol : NcolW'(ColsPerBeat);
      ram_wdata.col  = {ColsPerBeat{ErasedCol}};
    end else begin
      ram_wdata.sos  = wr_sos_i;
      ram_wdata.eos  = wr_eos_i;
      ram_wdata.ncol = wr_ncol_i;
      ram_wdata.col  = wr_col_i;
    end
  end

  // Circular buffer
  logic inflight_q;
  logic pf_push;
  logic pf_pop;
  logic pf_empty;
  logic [PrefetchCountW-1:0] pf_count;
  word_t pf_head;

  assign ram_we = direct_write || owed_write;
  assign ram_re = (fill_q != '0) && (32'(pf_count) + 32'(inflight_q) < PrefetchDepth);

  srdc_ram_1r1w #(
      .Depth(Beats),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  function automatic logic [AddrW-1:0] next_addr(logic [AddrW-1:0] addr);
    return (32'(addr) == Beats - 1) ? '0 : addr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      fill_q     <= '0;
      inflight_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      fill_q     <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (ram_we) begin
        wr_ptr_q <= next_addr(wr_ptr_q);
      end
      if (ram_re) begin
        rd_ptr_q <= next_addr(rd_ptr_q);
      end
      fill_q     <= fill_q + FillW'(ram_we) - FillW'(ram_re);
      inflight_q <= ram_re;
    end
  end

  // Words read ahead of the engine
  assign pf_push = inflight_q;

  srdc_fifo #(
      .T    (word_t),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (pf_push),
      .data_i (ram_rdata),
      // Reads are issued against the count, so the prefetch never sees a push when full
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_i  (pf_pop),
      .data_o (pf_head),
      .empty_o(pf_empty),
      .count_o(pf_count)
  );

  // One column per clock to the engine
  logic [ColIdxW-1:0] col_idx_q;
  logic take;
  logic word_done;

  assign col_valid_o = !pf_empty;
  assign col_o       = pf_head.col[col_idx_q];
  assign col_sos_o   = pf_head.sos && (col_idx_q == '0);
  assign word_done   = (NcolW'(col_idx_q) == pf_head.ncol - 1'b1);
  assign col_eos_o   = pf_head.eos && word_done;
  assign take        = col_valid_o && col_ready_i;
  assign pf_pop      = take && word_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_idx_q <= '0;
    end else if (flush_i) begin
      col_idx_q <= '0;
    end else if (take) begin
      col_idx_q <= word_done ? '0 : col_idx_q + 1'b1;
    end
  end

  // Segment headers, popped with the first column
  logic hdr_empty;

  srdc_fifo #(
      .T    (seg_hdr_t),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (hdr_push_i),
      .data_i (hdr_i),
      .full_o (hdr_full_o),
      .pop_i  (take && col_sos_o),
      .data_o (hdr_o),
      .empty_o(hdr_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Columns accepted and not yet taken, the dispatch load
  logic [LoadW-1:0] load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else if (flush_i) begin
      load_q <= '0;
    end else begin
      load_q <= load_q + (wr_valid_i ? LoadW'(wr_ncol_i) : '0) - LoadW'(take);
    end
  end

  assign load_o = load_q;

  `SRDC_ASSERT(BeatHasColumns, wr_valid_i |-> wr_ncol_i != '0 && 32'(wr_ncol_i) <= ColsPerBeat,
               clk_i, rst_ni)
  `SRDC_ASSERT(FillInRange, 32'(fill_q) <= Beats, clk_i, rst_ni)
  `SRDC_ASSERT(OneWriter, !(direct_write && owed_write), clk_i, rst_ni)
  `SRDC_ASSERT(NoReadOfEmpty, ram_re |-> fill_q != '0, clk_i, rst_ni)
  `SRDC_ASSERT(PrefetchRoom, pf_push |-> 32'(pf_count) < PrefetchDepth, clk_i, rst_ni)
  `SRDC_ASSERT(HdrNoOverflow, hdr_push_i |-> !hdr_full_o, clk_i, rst_ni)
  `SRDC_ASSERT(HdrBeforeColumns, col_valid_o && col_sos_o |-> !hdr_empty, clk_i, rst_ni)
  `SRDC_ASSERT(FragNoOverflow, frag_push |-> !frag_full, clk_i, rst_ni)
  `SRDC_ASSERT(LoadNoUnderflow, take |-> load_q != '0, clk_i, rst_ni)
  `SRDC_ASSERT(LoadNoWrap, load_q != '1, clk_i, rst_ni)
  `SRDC_ASSERT(WordHasColumns, col_valid_o |-> pf_head.ncol != '0, clk_i, rst_ni)
  `SRDC_ASSERT(ColumnHeld, col_valid_o && !col_ready_i && !flush_i |=> col_valid_o && $stable
                           ({col_o, col_sos_o, col_eos_o}), clk_i, rst_ni)

  `SRDC_COVER(CoverOverrun, wr_overrun_o, clk_i, rst_ni)
  `SRDC_COVER(CoverOwedSegmentStart, owed_write && ram_wdata.sos, clk_i, rst_ni)

endmodule
