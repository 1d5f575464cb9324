// Head-offset estimator, column products
//
// In dual-reader mode each lane is correlated with slicer decisions of the
// other track after its own track and its outer neighbour are cancelled. In
// SRTR mode the products are the odd and even sample energies. The pipeline
// takes four columns a clock and is skewed by two columns, so the step of beat
// j completes the products of columns 4j-2 to 4j+1, and one extra step follows
// a sector's last beat. The slicer registers its columns and the sector's taps
// before it multiplies.
module srdc_offset_products
  import srdc_pkg::*;
  import srdc_est_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic                                       beat_valid_i,
    input  est_beat_t                                  beat_i,
    input  logic                                       beat_drop_i,
    // Each stage reads only its own fields of the sets
    /* verilator lint_off UNUSEDSIGNAL */
    input  est_set_t    [      1:0]                    sets_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Words the loader is writing, read only by the checks
    input  logic                                       load_valid_i,
    input  logic        [      2:0]                    load_idx_i,
    input  logic                                       load_set_i,
    output logic                                       step_o,
    output logic                                       first_o,
    output logic                                       tail_o,
    output logic                                       par_o,
    output logic        [StepW-1:0]                    step_idx_o,
    output logic        [      2:1]                    valid_o,
    output logic        [      3:0]                    excl_o,
    output logic signed [      1:0][3:0][ProductW-1:0] prod_o,
    output logic                                       drop_o
);
  `include "srdc_assert.svh"

  localparam int unsigned SumW = SampleW + DecTapW + 3;
  localparam int unsigned SquareW = 2 * SampleW;

  // Dropped beats, carried beside the stages, which all advance every clock
  logic z_drop;
  logic z_drop_keep_q;
  logic [2:0] drop_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_drop_keep_q <= 1'b0;
      drop_pipe_q   <= '0;
    end else if (flush_i) begin
      z_drop_keep_q <= 1'b0;
      drop_pipe_q   <= '0;
    end else begin
      drop_pipe_q <= {drop_pipe_q[1:0], z_drop};
      if (beat_valid_i) begin
        z_drop_keep_q <= beat_drop_i;
      end
    end
  end

  assign drop_o = drop_pipe_q[2];

  // Slicer decisions of columns 4j-1 to 4j+2
  logic tail_q;
  logic z_step;
  logic z_tail;
  est_beat_t z_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  est_set_t z_set;
  /* verilator lint_on UNUSEDSIGNAL */
  est_col_t [1:0] z_keep_q;
  logic [1:0] z_erase_keep_q;
  logic [7:0] z_erase;
  logic [3:0] z_excl;
  est_col_t [5:0] z_cols;
  logic [StepW-1:0] z_step_idx_q;

  assign z_beat = beat_i;
  assign z_tail = tail_q;
  assign z_step = beat_valid_i || tail_q;
  assign z_drop = z_tail ? z_drop_keep_q : beat_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else if (flush_i) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= beat_valid_i && z_beat.eos;
    end
  end

  logic z_par_q;
  logic z_first;

  assign z_first = !z_tail && z_beat.first;
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      z_par_q <= z_beat.par;
    end
  end

  logic z_par;

  assign z_par = z_tail ? z_par_q : z_beat.par;
  assign z_set = sets_i[z_par];

  always_comb begin
    z_cols[0] = z_first ? '0 : z_keep_q[0];
    z_cols[1] = z_first ? '0 : z_keep_q[1];
    for (int i = 0; i < ColsPerBeat; i++) begin
      z_cols[2+i] = '0;
      if (!z_tail && (i < 32'(z_beat.ncol))) begin
        z_cols[2+i].valid = 1'b1;
        z_cols[2+i].erase = z_beat.col[i].erase;
        z_cols[2+i].x0 = z_beat.col[i].lane0;
        z_cols[2+i].x1 = z_beat.col[i].lane1;
      end
    end

    // Columns 4j-4 to 4j+3, a column is excluded if any within two of it is erased
    z_erase[1:0] = z_first ? '0 : z_erase_keep_q;
    for (int k = 0; k < 6; k++) begin
      z_erase[2+k] = z_cols[k].erase;
    end
    for (int i = 0; i < 4; i++) begin
      z_excl[i] = |z_erase[i+:5];
    end
  end

  // Columns and taps registered, then the filter sums and their signs
  logic p_step_q;
  logic p_first_q;
  logic p_tail_q;
  logic p_par_q;
  logic [StepW-1:0] p_step_idx_q;
  /* verilator lint_off UNUSEDSIGNAL */
  est_col_t [5:0] p_cols_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dec_tap_t [NumTracks-1:0][NumLanes-1:0][2:0] p_taps_q;
  logic [3:0] p_excl_q;
  est_dec_t [3:0][NumTracks-1:0] p_dec;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      for (int t = 0; t < NumTracks; t++) begin
        logic signed [SumW-1:0] z;
        z = '0;
        for (int k = 0; k < 3; k++) begin
          z += SumW'($signed(p_taps_q[t][0][k])) * SumW'($signed(p_cols_q[i+k].x0));
          z += SumW'($signed(p_taps_q[t][1][k])) * SumW'($signed(p_cols_q[i+k].x1));
        end
        if (!p_cols_q[i+1].valid) begin
          p_dec[i][t] = 2'sd0;
        end else if (z[SumW-1]) begin
          p_dec[i][t] = -2'sd1;
        end else begin
          p_dec[i][t] = 2'sd1;
        end
      end
    end
  end

  logic e_step_q;
  logic e_first_q;
  logic e_tail_q;
  logic e_par_q;
  logic [StepW-1:0] e_step_idx_q;
  est_col_t [3:0] e_cols_q;
  est_dec_t [3:0][NumTracks-1:0] e_dec_q;
  logic [3:0] e_excl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_step_q     <= 1'b0;
      e_step_q     <= 1'b0;
      z_step_idx_q <= '0;
    end else if (flush_i) begin
      p_step_q <= 1'b0;
      e_step_q <= 1'b0;
    end else begin
      p_step_q <= z_step;
      e_step_q <= p_step_q;
      if (z_step) begin
        z_step_idx_q <= z_first ? '0 : z_step_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (z_step) begin
      z_keep_q       <= z_cols[5:4];
      z_erase_keep_q <= z_erase[5:4];
      p_excl_q       <= z_excl;
      p_first_q      <= z_first;
      p_tail_q       <= z_tail;
      p_par_q        <= z_par;
      p_step_idx_q   <= z_first ? '0 : z_step_idx_q + 1'b1;
      p_cols_q       <= z_cols;
      p_taps_q       <= z_set.dec;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_step_q) begin
      e_excl_q     <= p_excl_q;
      e_first_q    <= p_first_q;
      e_tail_q     <= p_tail_q;
      e_par_q      <= p_par_q;
      e_step_idx_q <= p_step_idx_q;
      e_cols_q     <= p_cols_q[3:0];
      e_dec_q      <= p_dec;
    end
  end

  // Own track and cross-track side terms removed, columns 4j-2 to 4j+1
  /* verilator lint_off UNUSEDSIGNAL */
  est_set_t e_set;
  /* verilator lint_on UNUSEDSIGNAL */
  est_dec_t [1:0][NumTracks-1:0] e_prev_q;
  est_dec_t [5:0][NumTracks-1:0] e_dec;
  logic signed [1:0][3:0][ResidW-1:0] e_resid;

  assign e_set = sets_i[e_par_q];

  always_comb begin
    e_dec[0] = e_first_q ? '0 : e_prev_q[0];
    e_dec[1] = e_first_q ? '0 : e_prev_q[1];
    for (int i = 0; i < 4; i++) begin
      e_dec[2+i] = e_dec_q[i];
    end

    for (int i = 0; i < 4; i++) begin
      for (int l = 0; l < NumLanes; l++) begin
        logic signed [ResidW-1:0] own_mid;
        logic signed [ResidW-1:0] own_side;
        logic signed [ResidW-1:0] cross_side;
        logic signed [ResidW-1:0] x;
        logic signed [ResidW-1:0] cross_s;
        cross_s = ResidW'((l == 0) ? $signed(e_set.near_s) : $signed(e_set.far_s));
        x = ResidW'((l == 0) ? $signed(e_cols_q[i].x0) : $signed(e_cols_q[i].x1));
        own_mid = ResidW'($signed(e_set.own_c)) * ResidW'($signed(e_dec[i+1][l]));
        own_side = ResidW'($signed(e_set.own_s)) *
            (ResidW'($signed(e_dec[i][l])) + ResidW'($signed(e_dec[i+2][l])));
        cross_side = cross_s *
            (ResidW'($signed(e_dec[i][1-l])) + ResidW'($signed(e_dec[i+2][1-l])));
        e_resid[l][i] = x - own_mid - own_side - cross_side;
      end
    end
  end

  logic f_step_q;
  logic f_first_q;
  logic f_tail_q;
  logic f_par_q;
  logic [StepW-1:0] f_step_idx_q;
  logic [2:1] f_valid_q;
  logic signed [1:0][3:0][ResidW-1:0] f_resid_q;
  est_dec_t [3:0][NumTracks-1:0] f_dec_q;
  logic [3:0] f_excl_q;
  logic [3:0] f_col_valid_q;
  logic [1:0][3:0][ProductW-2:0] f_energy_q;

  // SRTR energies, product 0 from the odd lane and product 1 from the even lane
  logic [1:0][3:0][ProductW-2:0] e_energy;
  logic [3:0] e_col_valid;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      e_col_valid[i] = e_cols_q[i].valid;
      for (int l = 0; l < NumLanes; l++) begin
        logic signed [SampleW-1:0] x;
        logic signed [SquareW-1:0] wide;
        logic [SquareW-1:0] rounded;
        x = (l == 0) ? e_cols_q[i].x1 : e_cols_q[i].x0;
        wide = SquareW'(x);
        rounded = (SquareW'(wide * wide) + SquareW'(1 << (EnergyShift - 1))) >> EnergyShift;
        e_energy[l][i] = (rounded > SquareW'(EnergyMax)) ? (ProductW-1)'(EnergyMax) :
            rounded[ProductW-2:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_step_q <= 1'b0;
    end else if (flush_i) begin
      f_step_q <= 1'b0;
    end else begin
      f_step_q <= e_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_step_q) begin
      e_prev_q      <= e_dec_q[3:2];
      f_first_q     <= e_first_q;
      f_tail_q      <= e_tail_q;
      f_par_q       <= e_par_q;
      f_step_idx_q  <= e_step_idx_q;
      f_valid_q     <= {e_cols_q[2].valid, e_cols_q[1].valid};
      f_resid_q     <= e_resid;
      f_dec_q       <= e_dec[4:1];
      f_excl_q      <= e_excl_q;
      f_col_valid_q <= e_col_valid;
      f_energy_q    <= e_energy;
    end
  end

  // Outer track decided and removed, then the cross-track products
  /* verilator lint_off UNUSEDSIGNAL */
  est_set_t f_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [1:0][3:0][ProductW-1:0] f_prod;

  assign f_set = sets_i[f_par_q];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      for (int l = 0; l < NumLanes; l++) begin
        logic signed [ResidW-1:0] cross_c;
        logic signed [ResidW-1:0] outer_c;
        logic signed [ResidW-1:0] rest;
        logic signed [ResidW-1:0] clean;
        est_dec_t cross_dec;
        cross_dec = f_dec_q[i][1-l];
        cross_c = ResidW'((l == 0) ? $signed(f_set.near_c) : $signed(f_set.far_c));
        outer_c = ResidW'((l == 0) ? $signed(f_set.far_c) : $signed(f_set.near_c));
        rest = $signed(f_resid_q[l][i]) - cross_c * ResidW'(cross_dec);
        clean = rest[ResidW-1] ? $signed(f_resid_q[l][i]) + outer_c :
            $signed(f_resid_q[l][i]) - outer_c;
        if (f_set.srtr) begin
          f_prod[l][i] = (f_col_valid_q[i] && !f_excl_q[i]) ? ProductW'(f_energy_q[l][i]) : '0;
        end else if (cross_dec == 2'sd0 || f_excl_q[i]) begin
          f_prod[l][i] = '0;
        end else if (cross_dec[1]) begin
          f_prod[l][i] = ProductW'(-clean);
        end else begin
          f_prod[l][i] = ProductW'(clean);
        end
      end
    end
  end

  assign step_o     = f_step_q;
  assign first_o    = f_first_q;
  assign tail_o     = f_tail_q;
  assign par_o      = f_par_q;
  assign step_idx_o = f_step_idx_q;
  assign valid_o    = f_valid_q;
  assign excl_o     = f_excl_q;
  assign prod_o     = f_prod;

  `SRDC_ASSERT(TailSlotFree, tail_q |-> !beat_valid_i, clk_i, rst_ni)
  `SRDC_ASSERT(WordsBeforeSlicer,
               (z_step && load_valid_i) |-> (load_set_i != z_par || load_idx_i > 3'd3), clk_i,
               rst_ni)
  `SRDC_ASSERT(
      WordsBeforeResidual,
      (e_step_q && load_valid_i) |-> (load_set_i != e_par_q || load_idx_i == 3'(SetWords - 1)),
      clk_i, rst_ni)

endmodule
