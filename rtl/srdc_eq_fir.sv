// 2D equalizer datapath, four columns of both tracks per clock
//
// Buffer beats shift into a window of five beats, and when the middle beat is
// an output beat all 192 products are formed in one stage from the LMS working
// copy, which the LMS loads from the coefficient set named by the token. Three stages of 3-input adds reduce each column's 24
// products, and the last stage rounds and saturates to the equalizer output.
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

  localparam int unsigned Sum1W = ProdW + 2;
  localparam int unsigned Sum2W = ProdW + 4;
  localparam int unsigned Sum1N = TermsPerCol / 3;
  localparam int unsigned Sum2N = (Sum1N + 2) / 3;
  localparam int unsigned RoundBit = CoefFrac - 1;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [Sum1W-1:0] sum1_t;
  typedef logic signed [Sum2W-1:0] sum2_t;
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

  // Products, x_l[n + 6 - k] sits at window column i + 14 - k for output column i
  localparam int unsigned CenterCol = FirReach * ColsPerBeat + EqLead;

  prod_t [ColsPerBeat-1:0][NumTracks-1:0][TermsPerCol-1:0] prod_q;
  logic [ColsPerBeat-1:0] prod_erase_q;
  logic prod_valid_q;
  logic prod_set_q;
  eq_meta_t prod_meta_q;
  coef_set_t coef_sel;

  // The LMS working copy, loaded from the set of the stream
  assign coef_sel = coef_i;

  function automatic logic signed [SampleW-1:0] lane_sample(
      logic signed [SampleW-1:0] lane0, logic signed [SampleW-1:0] lane1, int lane);
    return (lane == 0) ? lane0 : lane1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (win_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          for (int l = 0; l < NumLanes; l++) begin
            for (int k = 0; k < EqTaps; k++) begin
              prod_q[i][t][l*EqTaps+k] <= prod_t'($signed(coef_sel[(t*NumLanes+l)*EqTaps+k])) *
                  prod_t'(lane_sample(win_q[i+CenterCol-k].lane0, win_q[i+CenterCol-k].lane1, l));
            end
          end
        end
        prod_erase_q[i] <= win_q[FirReach*ColsPerBeat+i].erase;
      end
      prod_meta_q <= win_meta_q;
      prod_set_q  <= win_set_q;
    end
  end

  // First adder level, 24 to 8 per column and track
  sum1_t [ColsPerBeat-1:0][NumTracks-1:0][Sum1N-1:0] sum1_q;
  logic [ColsPerBeat-1:0] sum1_erase_q;
  logic sum1_valid_q;
  logic sum1_set_q;
  eq_meta_t sum1_meta_q;

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          for (int g = 0; g < Sum1N; g++) begin
            sum1_q[i][t][g] <= Sum1W'(prod_q[i][t][3*g]) + Sum1W'(prod_q[i][t][3*g+1])
                + Sum1W'(prod_q[i][t][3*g+2]);
          end
        end
      end
      sum1_erase_q <= prod_erase_q;
      sum1_meta_q  <= prod_meta_q;
      sum1_set_q   <= prod_set_q;
    end
  end

  // Second level, 8 to 3
  sum2_t [ColsPerBeat-1:0][NumTracks-1:0][Sum2N-1:0] sum2_q;
  logic [ColsPerBeat-1:0] sum2_erase_q;
  logic sum2_valid_q;
  logic sum2_set_q;
  eq_meta_t sum2_meta_q;

  always_ff @(posedge clk_i) begin
    if (sum1_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          for (int g = 0; g < Sum2N; g++) begin
            sum2_t partial;
            partial = '0;
            for (int m = 3 * g; m < 3 * g + 3; m++) begin
              if (m < Sum1N) begin
                partial = partial + Sum2W'(sum1_q[i][t][m]);
              end
            end
            sum2_q[i][t][g] <= partial;
          end
        end
      end
      sum2_erase_q <= sum1_erase_q;
      sum2_meta_q  <= sum1_meta_q;
      sum2_set_q   <= sum1_set_q;
    end
  end

  // Last level, 3 to 1
  acc_t [ColsPerBeat-1:0][NumTracks-1:0] acc_q;
  logic [ColsPerBeat-1:0] acc_erase_q;
  logic acc_valid_q;
  logic acc_set_q;
  eq_meta_t acc_meta_q;

  always_ff @(posedge clk_i) begin
    if (sum2_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          acc_q[i][t] <= AccW'(sum2_q[i][t][0]) + AccW'(sum2_q[i][t][1]) + AccW'(sum2_q[i][t][2]);
        end
      end
      acc_erase_q <= sum2_erase_q;
      acc_meta_q  <= sum2_meta_q;
      acc_set_q   <= sum2_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      sum1_valid_q <= 1'b0;
      sum2_valid_q <= 1'b0;
      acc_valid_q  <= 1'b0;
    end else if (flush_i) begin
      prod_valid_q <= 1'b0;
      sum1_valid_q <= 1'b0;
      sum2_valid_q <= 1'b0;
      acc_valid_q  <= 1'b0;
    end else begin
      prod_valid_q <= win_valid_q;
      sum1_valid_q <= prod_valid_q;
      sum2_valid_q <= sum1_valid_q;
      acc_valid_q  <= sum2_valid_q;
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
          out_beat_q.col[i].y0    <= round_sat(acc_q[i][0]);
          out_beat_q.col[i].y1    <= round_sat(acc_q[i][1]);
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
