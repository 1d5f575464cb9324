// Sign-sign LMS of the equalizer coefficients
//
// The FIR multiplies with a working copy that is loaded from the table set at
// a sector start or a bank change and otherwise carries on across segments. A
// decision-feedback slicer on the FIR output gives each column's error, and
// every unerased body beat leaves one update per coefficient in a slot that is
// applied when the beat sixteen places later enters the FIR window.
module srdc_eq_lms
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  ctx_t      [NumSlots-1:0] ctx_i,
    input  logic                     shift_valid_i,
    // The LMS reads the framing and the header fields it needs from the beat records
    /* verilator lint_off UNUSEDSIGNAL */
    input  eq_meta_t                 shift_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     shift_set_i,
    input  coef_set_t [         1:0] table_i,
    input  logic                     win_valid_i,
    input  lane_col_t [ WinCols-1:0] win_i,
    input  logic                     eq_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  eq_beat_t                 eq_beat_i,
    input  seg_hdr_t                 eq_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output coef_set_t                coef_o
);
  `include "srdc_assert.svh"

  localparam int unsigned StreamBeats = WarmBeats + BodyBeats + TailBeats;
  localparam int unsigned StreamBeatW = $clog2(StreamBeats + 1);
  localparam int unsigned SideStages = 5;

  typedef logic signed [IsiW-1:0] isi_t;
  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [YW-1:0] y_t;
  typedef logic signed [TapW-1:0] tap_t;

  // Beat about to enter the window
  /* verilator lint_off UNUSEDSIGNAL */
  seg_hdr_t shift_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shift_beat;
  logic restart;
  logic [StreamBeatW-1:0] stream_beat;
  logic body;
  logic [LmsNumW-1:0] num;
  logic lms_en;
  logic apply;

  logic [BankW-1:0] last_bank_q;
  logic [StreamBeatW-1:0] stream_beat_q;
  logic [LmsNumW-1:0] num_q;
  logic [LmsEpochW-1:0] epoch_q;

  lms_step_t [LmsDelay-1:0][NumCoefs-1:0] slot_q;
  logic [LmsDelay-1:0] slot_valid_q;
  logic [LmsDelay-1:0] inflight_q;

  assign shift_hdr = shift_meta_i.hdr;
  assign shift_beat = shift_valid_i && !shift_hdr.empty;
  assign restart = shift_beat && shift_meta_i.sos && (shift_hdr.first || shift_hdr.bank != last_bank_q);
  assign stream_beat = shift_meta_i.sos ? '0 : stream_beat_q + 1'b1;
  assign body = shift_hdr.first ? (32'(stream_beat) < BodyBeats) :
      (32'(stream_beat) >= WarmBeats && 32'(stream_beat) < WarmBeats + BodyBeats);
  assign num = restart ? '0 : num_q + 1'b1;
  assign lms_en = ctx_i[shift_hdr.slot].desc.lms_en && ctx_i[shift_hdr.slot].det.lms_en;
  assign apply = shift_beat && !restart && slot_valid_q[num];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bank_q   <= '0;
      stream_beat_q <= '0;
      num_q         <= '0;
      epoch_q       <= '0;
    end else if (shift_beat && !flush_i) begin
      last_bank_q   <= shift_hdr.bank;
      stream_beat_q <= stream_beat;
      num_q         <= num;
      if (restart) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // Working copy
  lms_acc_t [NumCoefs-1:0] work_q;

  function automatic lms_acc_t step_sat(lms_acc_t acc, lms_step_t step);
    logic signed [LmsW:0] diff;
    diff = (LmsW + 1)'(acc) - (LmsW + 1)'(step);
    if (diff[LmsW] != diff[LmsW-1]) begin
      return diff[LmsW] ? {1'b1, {(LmsW - 1) {1'b0}}} : {1'b0, {(LmsW - 1) {1'b1}}};
    end
    return diff[LmsW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCoefs; c++) begin
      if (restart) begin
        work_q[c] <= {table_i[shift_set_i][c], 1'b1, {(LmsFrac - 1) {1'b0}}};
      end else if (apply) begin
        work_q[c] <= step_sat(work_q[c], slot_q[num][c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCoefs; c++) begin
      coef_o[c] = work_q[c][LmsW-1-:CoefW];
    end
  end

  // Beat in the window
  logic window_valid_q;
  logic window_update_q;
  logic [LmsNumW-1:0] window_num_q;
  logic [LmsEpochW-1:0] window_epoch_q;
  logic window_erased;
  logic window_updates;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
    end else if (flush_i) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= shift_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_beat) begin
      window_update_q <= lms_en && body;
      window_num_q <= num;
      window_epoch_q <= restart ? epoch_q + 1'b1 : epoch_q;
    end
  end

  always_comb begin
    window_erased = 1'b0;
    for (int c = 0; c < WinCols; c++) begin
      window_erased = window_erased || win_i[c].erase;
    end
  end

  assign window_updates = window_valid_q && window_update_q && !window_erased;

  // Side data alongside the FIR's product and adder stages
  logic [SideStages-1:0] side_valid_q;
  lms_side_t [SideStages-1:0] side_q;
  lms_side_t side_in;

  always_comb begin
    side_in.update = window_update_q && !window_erased;
    side_in.num = window_num_q;
    side_in.epoch = window_epoch_q;
    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < LmsXSpan; c++) begin
        logic signed [SampleW-1:0] x;
        x = (l == 0) ? win_i[LmsXLo+c].lane0 : win_i[LmsXLo+c].lane1;
        side_in.x_sign[l][c] = {x[SampleW-1], |x};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else if (flush_i) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[SideStages-2:0], window_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q <= {side_q[SideStages-2:0], side_in};
  end

  // Slicer ISI of every state, taps from the segment header
  logic l1_valid_q;
  lms_side_t l1_side_q;
  y_t [ColsPerBeat-1:0][NumTracks-1:0] l1_y_q;
  isi_t [NumTracks-1:0][SliceStates-1:0] l1_isi_q;
  tap_t [NumTracks-1:0] l1_h0_q;
  logic [NcolW-1:0] l1_ncol_q;
  logic l1_sos_q;
  logic l1_conv_q;
  logic [StateW-1:0] l1_init_q;

  function automatic isi_t level(logic bit_value, tap_t tap);
    return bit_value ? IsiW'(tap) : -IsiW'(tap);
  endfunction

  always_ff @(posedge clk_i) begin
    if (side_valid_q[SideStages-1]) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        l1_y_q[i][0] <= eq_beat_i.col[i].y0;
        l1_y_q[i][1] <= eq_beat_i.col[i].y1;
      end
      for (int t = 0; t < NumTracks; t++) begin
        for (int v = 0; v < SliceStates; v++) begin
          logic [StateW-1:0] s;
          s = StateW'(v);
          l1_isi_q[t][v] <= level(
              s[t], eq_hdr_i.target[t].h1
          ) + level(
              s[2+t], eq_hdr_i.target[t].h2
          ) + level(
              s[1-t], eq_hdr_i.target[t].g1
          ) + level(
              s[3-t], eq_hdr_i.target[t].g2
          );
        end
        l1_h0_q[t] <= eq_hdr_i.target[t].h0;
      end
      l1_side_q <= side_q[SideStages-1];
      l1_ncol_q <= eq_beat_i.ncol;
      l1_sos_q  <= eq_beat_i.sos;
      l1_conv_q <= eq_hdr_i.conv;
      l1_init_q <= eq_hdr_i.init_state;
    end
  end

  // Slicer compares against every state
  logic l2_valid_q;
  lms_side_t l2_side_q;
  y_t [ColsPerBeat-1:0][NumTracks-1:0] l2_y_q;
  isi_t [NumTracks-1:0][SliceStates-1:0] l2_isi_q;
  tap_t [NumTracks-1:0] l2_h0_q;
  logic [ColsPerBeat-1:0][NumTracks-1:0][SliceStates-1:0] l2_above_q;
  logic [NcolW-1:0] l2_ncol_q;
  logic l2_sos_q;
  logic l2_conv_q;
  logic [StateW-1:0] l2_init_q;

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          for (int v = 0; v < SliceStates; v++) begin
            l2_above_q[i][t][v] <= ErrW'(l1_y_q[i][t]) >= ErrW'(l1_isi_q[t][v]);
          end
        end
      end
      l2_y_q    <= l1_y_q;
      l2_isi_q  <= l1_isi_q;
      l2_h0_q   <= l1_h0_q;
      l2_side_q <= l1_side_q;
      l2_ncol_q <= l1_ncol_q;
      l2_sos_q  <= l1_sos_q;
      l2_conv_q <= l1_conv_q;
      l2_init_q <= l1_init_q;
    end
  end

  // Decision feedback through the four columns, state carried between beats
  logic l3_valid_q;
  lms_side_t l3_side_q;
  y_t [ColsPerBeat-1:0][NumTracks-1:0] l3_y_q;
  isi_t [NumTracks-1:0][SliceStates-1:0] l3_isi_q;
  tap_t [NumTracks-1:0] l3_h0_q;
  logic [ColsPerBeat-1:0][StateW-1:0] l3_state_q;
  logic [ColsPerBeat-1:0][NumTracks-1:0] l3_dec_q;
  logic [NcolW-1:0] l3_ncol_q;
  logic l3_conv_q;
  logic [StateW-1:0] slice_state_q;

  logic [ColsPerBeat-1:0][StateW-1:0] chain_state;
  logic [ColsPerBeat-1:0][NumTracks-1:0] chain_dec;
  logic [StateW-1:0] chain_next;

  always_comb begin
    logic [StateW-1:0] s;
    s = l2_sos_q ? l2_init_q : slice_state_q;
    for (int i = 0; i < ColsPerBeat; i++) begin
      chain_state[i] = s;
      chain_dec[i][0] = l2_above_q[i][0][s];
      chain_dec[i][1] = l2_conv_q ? 1'b0 : l2_above_q[i][1][s];
      s = {s[1:0], chain_dec[i][1], chain_dec[i][0]};
    end
    chain_next = s;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_state_q <= '0;
    end else if (l2_valid_q) begin
      slice_state_q <= chain_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l2_valid_q) begin
      l3_state_q <= chain_state;
      l3_dec_q   <= chain_dec;
      l3_y_q     <= l2_y_q;
      l3_isi_q   <= l2_isi_q;
      l3_h0_q    <= l2_h0_q;
      l3_side_q  <= l2_side_q;
      l3_ncol_q  <= l2_ncol_q;
      l3_conv_q  <= l2_conv_q;
    end
  end

  // Error signs, zero past the last column and on track 1 in conventional mode
  logic l4_valid_q;
  lms_side_t l4_side_q;
  sgn_t [ColsPerBeat-1:0][NumTracks-1:0] l4_err_sign_q;

  always_ff @(posedge clk_i) begin
    if (l3_valid_q) begin
      for (int i = 0; i < ColsPerBeat; i++) begin
        for (int t = 0; t < NumTracks; t++) begin
          err_t e;
          e = ErrW'(l3_y_q[i][t]) - ErrW'(l3_isi_q[t][l3_state_q[i]])
              - (l3_dec_q[i][t] ? ErrW'(l3_h0_q[t]) : -ErrW'(l3_h0_q[t]));
          if (i >= 32'(l3_ncol_q) || (t == 1 && l3_conv_q)) begin
            l4_err_sign_q[i][t] <= '0;
          end else begin
            l4_err_sign_q[i][t] <= {e[ErrW-1], |e};
          end
        end
      end
      l4_side_q <= l3_side_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l4_valid_q <= 1'b0;
    end else if (flush_i) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l4_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= side_valid_q[SideStages-1];
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l4_valid_q <= l3_valid_q;
    end
  end

  // Update sums, written into the beat's slot
  lms_step_t [NumCoefs-1:0] step;
  logic write;

  always_comb begin
    for (int t = 0; t < NumTracks; t++) begin
      for (int l = 0; l < NumLanes; l++) begin
        for (int k = 0; k < EqTaps; k++) begin
          lms_step_t sum;
          sum = '0;
          for (int i = 0; i < ColsPerBeat; i++) begin
            sum = sum + LmsStepW'(l4_err_sign_q[i][t] * l4_side_q.x_sign[l][i+EqTaps-1-k]);
          end
          step[(t*NumLanes+l)*EqTaps+k] = sum;
        end
      end
    end
  end

  assign write = l4_valid_q && l4_side_q.update && (l4_side_q.epoch == epoch_q) && !restart;

  always_ff @(posedge clk_i) begin
    if (write) begin
      slot_q[l4_side_q.num] <= step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      inflight_q   <= '0;
    end else if (flush_i || restart) begin
      slot_valid_q <= '0;
      inflight_q   <= '0;
    end else begin
      if (apply) begin
        slot_valid_q[num] <= 1'b0;
      end
      if (write) begin
        slot_valid_q[l4_side_q.num] <= 1'b1;
        inflight_q[l4_side_q.num]   <= 1'b0;
      end
      if (window_updates && window_epoch_q == epoch_q) begin
        inflight_q[window_num_q] <= 1'b1;
      end
    end
  end

  `SRDC_ASSERT(SideMatchesFir, side_valid_q[SideStages-1] == (eq_valid_i && !eq_hdr_i.empty),
               clk_i, rst_ni)
  `SRDC_ASSERT(WindowBeatMatches, window_valid_q |-> win_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(UpdateArrivesInTime, (shift_beat && !restart) |-> !inflight_q[num], clk_i, rst_ni)
  `SRDC_ASSERT(SlotFreeOnWrite, write |-> !slot_valid_q[l4_side_q.num], clk_i, rst_ni)
  `SRDC_ASSERT(NoApplyOnWrittenSlot, (write && apply) |-> (num != l4_side_q.num), clk_i, rst_ni)
  `SRDC_ASSERT(FirstSegmentRestarts,
               (shift_beat && shift_meta_i.sos && shift_hdr.first) |-> restart, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(RestartKnown, restart, clk_i, rst_ni)

endmodule
