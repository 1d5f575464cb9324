// Head-offset estimator, window sums
//
// The column products are summed in pairs and then over 256-column windows
// aligned to column 0. Every finished window pushes its two sums into a
// seven-window boxcar and leaves with the boxcar totals, which the decision
// compares against the thresholds.
module srdc_offset_windows
  import srdc_pkg::*;
  import srdc_est_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic                                       step_i,
    input  logic                                       first_i,
    input  logic                                       tail_i,
    input  logic                                       par_i,
    input  logic        [StepW-1:0]                    step_idx_i,
    input  logic        [      2:1]                    valid_i,
    input  logic        [      3:0]                    excl_i,
    input  logic signed [      1:0][3:0][ProductW-1:0] prod_i,
    input  logic                                       drop_i,
    // Only the mode and bank flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  est_set_t    [      1:0]                    sets_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       close_valid_o,
    output est_close_t                                 close_o
);
  `include "srdc_assert.svh"

  // Products registered, the drop flag alongside
  logic s_step_q;
  logic s_first_q;
  logic s_par_q;
  logic s_push_col_q;
  logic [StepW-1:0] s_step_idx_q;
  logic signed [1:0][3:0][ProductW-1:0] s_prod_q;
  logic [3:0] s_erase_q;
  logic s_complete_q;
  logic [1:0] drop_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_step_q    <= 1'b0;
      drop_pipe_q <= '0;
    end else if (flush_i) begin
      s_step_q    <= 1'b0;
      drop_pipe_q <= '0;
    end else begin
      s_step_q    <= step_i;
      drop_pipe_q <= {drop_pipe_q[0], drop_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      s_first_q    <= first_i;
      s_par_q      <= par_i;
      s_step_idx_q <= step_idx_i;
      s_prod_q     <= prod_i;
      s_complete_q <= valid_i[1];
      s_push_col_q <= !tail_i && valid_i[2];
      for (int i = 0; i < 4; i++) begin
        s_erase_q[i] <= excl_i[i];
      end
    end
  end

  // Pair sums, columns 4j-2 and 4j-1 belong to the window before a boundary
  logic signed [1:0][PairW-1:0] s_low;
  logic signed [1:0][PairW-1:0] s_high;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      s_low[l]  = PairW'($signed(s_prod_q[l][0])) + PairW'($signed(s_prod_q[l][1]));
      s_high[l] = PairW'($signed(s_prod_q[l][2])) + PairW'($signed(s_prod_q[l][3]));
    end
  end

  logic a_step_q;
  logic a_first_q;
  logic a_par_q;
  logic a_push_col_q;
  logic a_complete_q;
  logic [StepW-1:0] a_step_idx_q;
  logic signed [1:0][PairW-1:0] a_low_q;
  logic signed [1:0][PairW-1:0] a_high_q;
  logic [1:0] a_excl_low_q;
  logic [1:0] a_excl_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_step_q <= 1'b0;
    end else if (flush_i) begin
      a_step_q <= 1'b0;
    end else begin
      a_step_q <= s_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_step_q) begin
      a_first_q     <= s_first_q;
      a_par_q       <= s_par_q;
      a_push_col_q  <= s_push_col_q;
      a_complete_q  <= s_complete_q;
      a_step_idx_q  <= s_step_idx_q;
      a_low_q       <= s_low;
      a_high_q      <= s_high;
      a_excl_low_q  <= 2'(s_erase_q[0]) + 2'(s_erase_q[1]);
      a_excl_high_q <= 2'(s_erase_q[2]) + 2'(s_erase_q[3]);
    end
  end

  // Window sums. A window closes on the step whose first pair is its last two columns.
  logic signed [1:0][WinSumW-1:0] acc_q;
  logic [ExclW-1:0] excl_q;
  logic [ExclW-1:0] a_excl;
  logic a_close;
  logic signed [1:0][WinSumW-1:0] a_sum;
  logic signed [1:0][WinSumW-1:0] a_acc;
  logic a_erased;

  assign a_close = (a_step_idx_q[5:0] == '0) && (a_step_idx_q != '0);
  assign a_acc = a_first_q ? '0 : acc_q;
  assign a_excl = (a_first_q ? '0 : excl_q) + ExclW'(a_excl_low_q);
  assign a_erased = a_excl > ExclW'(MaxExcluded);

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      a_sum[l] = a_acc[l] + WinSumW'($signed(a_low_q[l]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_step_q) begin
      for (int l = 0; l < NumLanes; l++) begin
        acc_q[l] <= a_close ? WinSumW'($signed(a_high_q[l])) :
            a_sum[l] + WinSumW'($signed(a_high_q[l]));
      end
      excl_q <= (a_close ? '0 : a_excl) + ExclW'(a_excl_high_q);
    end
  end

  logic b_close_q;
  logic b_first_q;
  logic b_par_q;
  logic b_complete_q;
  logic b_erased_q;
  logic b_push_q;
  logic [SegIdxW-1:0] b_seg_q;
  logic b_drop_q;
  logic signed [1:0][WinSumW-1:0] b_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_close_q <= 1'b0;
      b_first_q <= 1'b0;
    end else if (flush_i) begin
      b_close_q <= 1'b0;
      b_first_q <= 1'b0;
    end else begin
      b_close_q <= a_step_q && a_close;
      b_first_q <= a_step_q && a_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_step_q) begin
      b_par_q      <= a_par_q;
      b_complete_q <= a_complete_q;
      b_erased_q   <= a_erased;
      b_push_q     <= a_push_col_q && (a_step_idx_q[7:0] == '0);
      b_drop_q     <= drop_pipe_q[1];
      b_seg_q      <= SegIdxW'(a_step_idx_q >> 8);
      b_sum_q      <= a_sum;
    end
  end

  // Seven-window boxcar, erased windows counting as zero
  logic signed [Boxcar-1:0][1:0][WinSumW-1:0] box_q;
  logic signed [1:0][BoxSumW-1:0] box_sum_q;
  logic signed [1:0][WinSumW-1:0] b_add;
  logic signed [1:0][BoxSumW-1:0] b_total;

  assign b_add = b_erased_q ? '0 : b_sum_q;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      b_total[l] = box_sum_q[l] + BoxSumW'($signed(b_add[l])) -
          BoxSumW'($signed(box_q[Boxcar-1][l]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_q     <= '0;
      box_sum_q <= '0;
    end else if (flush_i || b_first_q) begin
      box_q     <= '0;
      box_sum_q <= '0;
    end else if (b_close_q) begin
      box_q     <= {box_q[Boxcar-2:0], b_add};
      box_sum_q <= b_total;
    end
  end

  // Closed window with its boxcar totals
  logic close_valid_q;
  est_close_t close_q;
  logic b_decides;

  assign b_decides = sets_i[b_par_q].dual || sets_i[b_par_q].srtr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
    end else if (flush_i) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= b_close_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_close_q) begin
      close_q.par    <= b_par_q;
      close_q.decide <= b_decides && b_complete_q && !b_erased_q && !b_drop_q;
      close_q.push   <= b_push_q && sets_i[b_par_q].bank_auto && !b_drop_q;
      close_q.seg    <= b_seg_q;
      close_q.bn     <= b_total[0];
      close_q.bf     <= b_total[1];
    end
  end

  assign close_valid_o = close_valid_q;
  assign close_o       = close_q;

  `SRDC_ASSERT(FirstStepNeverCloses, !(b_close_q && b_first_q), clk_i, rst_ni)

endmodule
