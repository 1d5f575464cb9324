// Sample window of the equalizer FIR.
//
// Each token from the sequencing is registered beside the buffer read it goes with. A shift token
// moves the window on by one beat, which enters as the newest beat after the mode's lane masking.
// When the middle beat is an output beat, we flag the window valid for a clock, and every column
// takes its taps straight from the window flops.
module srdc_eq_fir_window
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      flush_i,
    input  logic                                                      tok_valid_i,
    input  eq_tok_t                                                   tok_i,
    input  lane_col_t [ColsPerBeat-1:0]                               rd_data_i,
    output logic      [            1:0]                               set_busy_o,
    output logic                                                      shift_valid_o,
    output eq_meta_t                                                  shift_meta_o,
    output logic                                                      shift_set_o,
    output logic                                                      win_valid_o,
    output lane_col_t [    WinCols-1:0]                               win_o,
    output logic                                                      win_set_o,
    output eq_meta_t                                                  win_meta_o,
    output logic      [ColsPerBeat-1:0]                               win_erase_o,
    // Term l * EqTaps + k of column i is tap k of lane l
    output logic      [ColsPerBeat-1:0][TermsPerCol-1:0][SampleW-1:0] tap_o
);
  `include "srdc_assert.svh"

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
  assign win_set_o     = win_set_q;
  assign win_meta_o    = win_meta_q;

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

  always_comb begin
    for (int i = 0; i < ColsPerBeat; i++) begin
      win_erase_o[i] = win_q[FirReach*ColsPerBeat+i].erase;
      for (int k = 0; k < EqTaps; k++) begin
        tap_o[i][k]        = win_q[i+CenterCol-k].lane0;
        tap_o[i][EqTaps+k] = win_q[i+CenterCol-k].lane1;
      end
    end
  end

  `SRDC_ASSERT(TokenKnown, tok_valid_i |-> !$isunknown({tok_i.shift, tok_i.emit, tok_i.set}),
               clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(WindowValidKnown, win_valid_o, clk_i, rst_ni)

endmodule
