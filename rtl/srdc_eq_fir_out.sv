// Output side of the equalizer FIR.
//
// A valid window starts a beat down four stages that match those of the column units, and the
// valid of each stage is the enable of the next column stage. The erasure flags, the set and the
// beat's sideband ride along. In the fifth clock we round and saturate every column sum into the
// output beat and clear the columns past the stream's end.
module srdc_eq_fir_out
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                flush_i,
    input  logic                                                win_valid_i,
    input  logic                                                win_set_i,
    input  eq_meta_t                                            win_meta_i,
    input  logic     [ColsPerBeat-1:0]                          win_erase_i,
    output logic                                                prod_en_o,
    output logic                                                sum1_en_o,
    output logic                                                acc_en_o,
    input  logic     [ColsPerBeat-1:0][NumTracks-1:0][AccW-1:0] acc_i,
    output logic                                                eq_valid_o,
    output eq_beat_t                                            eq_beat_o,
    output seg_hdr_t                                            eq_hdr_o
);
  `include "srdc_assert.svh"

  localparam int unsigned RoundBit = CoefFrac - 1;

  typedef logic signed [AccW-1:0] acc_t;

  // Valid, erasure flags and beat data beside the column stages
  logic tap_valid_q;
  logic prod_valid_q;
  logic sum1_valid_q;
  logic acc_valid_q;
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
    if (win_valid_i) begin
      tap_erase_q <= win_erase_i;
      tap_meta_q  <= win_meta_i;
      tap_set_q   <= win_set_i;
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
      tap_valid_q  <= win_valid_i;
      prod_valid_q <= tap_valid_q;
      sum1_valid_q <= prod_valid_q;
      acc_valid_q  <= sum1_valid_q;
    end
  end

  assign prod_en_o = tap_valid_q;
  assign sum1_en_o = prod_valid_q;
  assign acc_en_o  = sum1_valid_q;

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
          out_beat_q.col[i].y0    <= round_sat(acc_i[i][0]);
          out_beat_q.col[i].y1    <= round_sat(acc_i[i][1]);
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
  `SRDC_ASSERT_KNOWN(OutValidKnown, eq_valid_o, clk_i, rst_ni)

endmodule
