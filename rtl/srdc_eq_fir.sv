// 2D equalizer datapath, four columns of both tracks per clock
//
// Buffer beats shift into the five-beat window of srdc_eq_fir_window. When the middle beat is an
// output beat, every column and track takes its taps from the window and the LMS working copy into
// its own srdc_eq_fir_col, which multiplies and sums them in four stages. srdc_eq_fir_out carries
// the valid and sideband beside those stages and rounds the sums into the output beat. Every unit
// is laid out alone, so this level only connects them.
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

  // Window
  logic win_set;
  eq_meta_t win_meta;
  logic [ColsPerBeat-1:0] win_erase;
  logic [ColsPerBeat-1:0][TermsPerCol-1:0][SampleW-1:0] tap;

  srdc_eq_fir_window u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .tok_valid_i  (tok_valid_i),
      .tok_i        (tok_i),
      .rd_data_i    (rd_data_i),
      .set_busy_o   (set_busy_o),
      .shift_valid_o(shift_valid_o),
      .shift_meta_o (shift_meta_o),
      .shift_set_o  (shift_set_o),
      .win_valid_o  (win_valid_o),
      .win_o        (win_o),
      .win_set_o    (win_set),
      .win_meta_o   (win_meta),
      .win_erase_o  (win_erase),
      .tap_o        (tap)
  );

  // Multiply-accumulate of each column and track
  logic prod_en;
  logic sum1_en;
  logic acc_en;
  logic [ColsPerBeat-1:0][NumTracks-1:0][AccW-1:0] column_acc;

  for (genvar i = 0; i < ColsPerBeat; i++) begin : g_col
    for (genvar t = 0; t < NumTracks; t++) begin : g_track
      srdc_eq_fir_col u_mac (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .prod_en_i(prod_en),
          .sum1_en_i(sum1_en),
          .acc_en_i (acc_en),
          .sample_i (tap[i]),
          .coef_i   (coef_i[t*TermsPerCol+:TermsPerCol]),
          .acc_o    (column_acc[i][t])
      );
    end
  end

  // Stage valids, round and saturate
  srdc_eq_fir_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .win_valid_i(win_valid_o),
      .win_set_i  (win_set),
      .win_meta_i (win_meta),
      .win_erase_i(win_erase),
      .prod_en_o  (prod_en),
      .sum1_en_o  (sum1_en),
      .acc_en_o   (acc_en),
      .acc_i      (column_acc),
      .eq_valid_o (eq_valid_o),
      .eq_beat_o  (eq_beat_o),
      .eq_hdr_o   (eq_hdr_o)
  );

  `SRDC_ASSERT(BeatLatency, eq_valid_o |-> $past(win_valid_o, 5), clk_i, rst_ni)

endmodule
