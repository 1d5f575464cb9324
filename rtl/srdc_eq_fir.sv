// 2D equalizer datapath, four columns of both tracks per clock
//
// Buffer beats shift into a window of five beats. When the middle beat is an output beat, every
// column and track takes its taps from the window and the LMS working copy into its own
// srdc_eq_fir_col, which multiplies and sums them in four stages. Here we keep the window, the
// valid and sideband pipelines beside those stages, and the final round and saturate.
module srdc_eq_fir
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        tok_valid_i,
    input  eq_tok_t                     tok_i,
    input  lane_col_t [ColsPerBeat-1:0] rd_data_i,
    input  coef_set_t                   coef_i,
    output logic      [            1:0] set_busy_o,
    output logic                        shift_valid_o,
    output eq_meta_t                    shift_meta_o,
    output logic                        shift_set_o,
    output logic                        win_valid_o,
    output lane_col_t [    WinCols-1:0] win_o,
    output logic                        eq_valid_o,
    output eq_beat_t                    eq_beat_o,
    output seg_hdr_t                    eq_hdr_o
);
  `include "srdc_assert.svh"

  localparam int unsigned RoundBit = CoefFrac - 1;

  typedef logic signed [AccW-1:0] acc_t;

  // Token aligned with the buffer read data
  logic tok_valid_q;
  eq_tok_t tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else if (flush_i) begin
      tok_valid_q <= 1'b0;
    end else begin
      tok_valid_q <= tok_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i) begin
      tok_q <= tok_i;
    end
  end

  // Window of five beats, oldest column first
  lane_col_t [WinCols-1:0] win_q;
  logic win_valid_q;
  logic win_set_q;
  eq_meta_t win_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else if (flush_i) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= tok_valid_q && tok_q.emit;
    end
  end

  // Lane 1 is forced to zero in conventional mode, whatever the front end sends
  lane_col_t [ColsPerBeat-1:0] new_beat;

  always_comb begin
    new_beat = rd_data_i;
    for (int c = 0; c < ColsPerBeat; c++) begin
      if (tok_q.zero) begin
        new_beat[c] = '0;
      end else if (tok_q.lane1_off) begin
        new_beat[c].lane1 = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_q && tok_q.shift) begin
      win_q[WinCols-ColsPerBeat-1:0] <= win_q[WinCols-1:ColsPerBeat];
      win_q[WinCols-1-:ColsPerBeat]  <= new_beat;
    end
    if (tok_valid_q) begin
      win_set_q  <= tok_q.set;
      win_meta_q <= tok_q.meta;
    end
  end

  assign shift_valid_o = tok_valid_q && tok_q.emit;
  assign shift_meta_o  = tok_q.meta;
  assign shift_set_o   = tok_q.set;
  assign win_valid_o   = win_valid_q;
  assign win_o         = win_q;

  always_comb begin
    set_busy_o = '0;
    if (tok_valid_q) begin
      set_busy_o[tok_q.set] = 1'b1;
    end
    if (win_valid_q) begin
      set_busy_o[win_set_q] = 1'b1;
    end
  end

  // Taps of output column i, x_l[n + 6 - k] at window column i + 14 - k
  localparam int unsigned CenterCol = FirReach * ColsPerBeat + EqLead;

  logic [ColsPerBeat-1:0][TermsPerCol-1:0][SampleW-1:0] tap_sample;
  coef_set_t coef_sel;

  always_comb begin
    for (int i = 0; i < ColsPerBeat; i++) begin
      for (int k = 0; k < EqTaps; k++) begin
        tap_sample[i][k]        = win_q[i+CenterCol-k].lane0;
        tap_sample[i][EqTaps+k] = win_q[i+CenterCol-k].lane1;
      end
    end
  end

  // The LMS working copy, loaded from the set of the stream
  assign coef_sel = coef_i;

  // Multiply-accumulate of each column and track
  logic tap_valid_q;
  logic prod_valid_q;
  logic sum1_valid_q;
  logic acc_valid_q;
  acc_t [ColsPerBeat-1:0][NumTracks-1:0] column_acc;

  for (genvar i = 0; i < ColsPerBeat; i++) begin : g_col
    for (genvar t = 0; t < NumTracks; t++) begin : g_track
      srdc_eq_fir_col u_mac (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .prod_en_i(tap_valid_q),
          .sum1_en_i(prod_valid_q),
          .acc_en_i (sum1_valid_q),
          .sample_i (tap_sample[i]),
          .coef_i   (coef_sel[t*TermsPerCol+:TermsPerCol]),
          .acc_o    (column_acc[i][t])
      );
    end
  end

  // Erasure flags and beat data beside the column stages
  logic [ColsPerBeat-1:0] tap_erase_q;
  logic tap_set_q;
  eq_meta_t tap_meta_q;
  logic [ColsPerBeat-1:0] prod_erase_q;
  logic prod_set_q;
  eq_meta_t prod_meta_q;
  logic [ColsPerBeat-1:0] sum1_erase_q;
  logic sum1_set_q;
  eq_meta_t sum1_meta_q;
  logic [ColsPerBeat-1:0] acc_erase_q;
  logic acc_set_q;
  eq_meta_t acc_meta_q;

  always_ff @(posedge clk_i) begin
    if (win_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        tap_erase_q[i] <= win_q[FirReach*ColsPerBeat+i].erase;
      end
      tap_meta_q <= win_meta_q;
      tap_set_q  <= win_set_q;
    end
    if (tap_valid_q) begin
      prod_erase_q <= tap_erase_q;
      prod_meta_q  <= tap_meta_q;
      prod_set_q   <= tap_set_q;
    end
    if (prod_valid_q) begin
      sum1_erase_q <= prod_erase_q;
      sum1_meta_q  <= prod_meta_q;
      sum1_set_q   <= prod_set_q;
    end
    if (sum1_valid_q) begin
      acc_erase_q <= sum1_erase_q;
      acc_meta_q  <= sum1_meta_q;
      acc_set_q   <= sum1_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      sum1_valid_q <= 1'b0;
      acc_valid_q  <= 1'b0;
    end else if (flush_i) begin
      tap_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      sum1_valid_q <= 1'b0;
      acc_valid_q  <= 1'b0;
    end else begin
      tap_valid_q  <= win_valid_q;
      prod_valid_q <= tap_valid_q;
      sum1_valid_q <= prod_valid_q;
      acc_valid_q  <= sum1_valid_q;
    end
  end

  // Round, saturate and drop columns past the stream end
  localparam acc_t YMax = acc_t'((1 << (YW - 1)) - 1);
  localparam acc_t YMin = -acc_t'(1 << (YW - 1));

  function automatic logic signed [YW-1:0] round_sat(acc_t acc);
    acc_t shifted;
    logic signed [YW-1:0] y;
    shifted = (acc + acc_t'(1 << RoundBit)) >>> CoefFrac;
    if (shifted > YMax) begin
      y = YMax[YW-1:0];
    end else if (shifted < YMin) begin
      y = YMin[YW-1:0];
    end else begin
      y = shifted[YW-1:0];
    end
    return y;
  endfunction

  logic out_valid_q;
  logic out_set_q;
  eq_beat_t out_beat_q;
  seg_hdr_t out_hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= acc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        if (i < 32'(acc_meta_q.ncol)) begin
          out_beat_q.col[i].y0    <= round_sat(column_acc[i][0]);
          out_beat_q.col[i].y1    <= round_sat(column_acc[i][1]);
          out_beat_q.col[i].erase <= acc_erase_q[i];
        end else begin
          out_beat_q.col[i] <= '0;
        end
      end
      out_beat_q.ncol   <= acc_meta_q.ncol;
      out_beat_q.sos    <= acc_meta_q.sos;
      out_beat_q.eos    <= acc_meta_q.eos;
      out_beat_q.last   <= acc_meta_q.last;
      out_beat_q.status <= acc_meta_q.status;
      out_hdr_q         <= acc_meta_q.hdr;
      out_set_q         <= acc_set_q;
    end
  end

  assign eq_valid_o = out_valid_q;
  assign eq_beat_o  = out_beat_q;
  assign eq_hdr_o   = out_hdr_q;

  // Stream framing at the output
  logic in_stream_q;
  logic stream_set_q;
  logic [BankW-1:0] stream_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stream_q   <= 1'b0;
      stream_set_q  <= 1'b0;
      stream_bank_q <= '0;
    end else if (flush_i) begin
      in_stream_q <= 1'b0;
    end else if (out_valid_q) begin
      in_stream_q <= !out_beat_q.eos;
      if (out_beat_q.sos) begin
        stream_set_q  <= out_set_q;
        stream_bank_q <= out_hdr_q.bank;
      end
    end
  end

  `SRDC_ASSERT(SosOpensStream, (out_valid_q && out_beat_q.sos) |-> !in_stream_q, clk_i, rst_ni)
  `SRDC_ASSERT(BeatInsideStream, (out_valid_q && !out_beat_q.sos) |-> in_stream_q, clk_i, rst_ni)
  `SRDC_ASSERT(
      OneSetPerStream,
      (out_valid_q && !out_beat_q.sos) |-> (out_set_q == stream_set_q && out_hdr_q.bank == stream_bank_q),
      clk_i, rst_ni)
  `SRDC_ASSERT(FullBeatsInsideStream,
               (out_valid_q && !out_beat_q.eos) |-> (32'(out_beat_q.ncol) == ColsPerBeat), clk_i,
               rst_ni)
  `SRDC_ASSERT(LastEndsStream, (out_valid_q && out_beat_q.last) |-> out_beat_q.eos, clk_i, rst_ni)
  `SRDC_ASSERT(
      EmptyIsOneBeat,
      (out_valid_q && out_hdr_q.empty && out_beat_q.sos) |-> (out_beat_q.eos && out_beat_q.last && out_beat_q.ncol == '0),
      clk_i, rst_ni)
  `SRDC_ASSERT(TokenKnown, tok_valid_i |-> !$isunknown({tok_i.shift, tok_i.emit, tok_i.set}),
               clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(OutValidKnown, eq_valid_o, clk_i, rst_ni)

endmodule
