// Head-offset estimator, column side
//
// In dual-reader mode each lane is correlated with slicer decisions of the
// other track after its own track and its outer neighbour are cancelled. In
// SRTR mode the products are the odd and even sample energies. The products are
// summed over 256-column windows aligned to column 0. The pipeline takes four
// columns a clock and is skewed by two columns, so the step of beat j completes
// the products of columns 4j-2 to 4j+1, and one extra step follows a sector's
// last beat. The slicer registers its columns and the sector's taps before it
// multiplies, so the delay line in front of it is one clock shorter. Every
// finished window leaves with its seven-window sums.
module srdc_offset_est
  import srdc_pkg::*;
  import srdc_est_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     fe_valid_i,
    // Only the columns and sector flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_beat_t                 fe_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     drop_i,
    input  ctx_t      [NumSlots-1:0] ctx_i,
    output logic                     thr_req_o,
    output logic                     thr_copy_o,
    output logic      [ThrWordW-1:0] thr_addr_o,
    input  logic                     thr_gnt_i,
    input  logic      [        31:0] thr_rdata_i,
    output logic                     bin_o,
    output logic      [   SlotW-1:0] bin_slot_o,
    output logic      [   BankW-1:0] bin_value_o,
    output logic                     bank_valid_o,
    output seg_bank_t                bank_o,
    input  logic                     bank_pop_i
);
  `include "srdc_assert.svh"

  localparam int unsigned SumW = SampleW + DecTapW + 3;
  localparam int unsigned SquareW = 2 * SampleW;

  // Beat classes, counted as the elastic buffer counts sectors
  logic beat_data;
  logic beat_hist;
  logic beat_empty;
  logic sector_open;
  logic in_sector_q;
  logic par_q;
  logic first_q;
  logic [srdc_eq_pkg::SeqW-1:0] seq_q;

  // Each stage reads only its own fields of the context and the sets
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t open_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_data = fe_valid_i && !fe_beat_i.empty && !fe_beat_i.hist;
  assign beat_hist = fe_valid_i && !fe_beat_i.empty && fe_beat_i.hist;
  assign beat_empty = fe_valid_i && fe_beat_i.empty;
  assign sector_open = beat_hist && !in_sector_q;
  assign open_ctx = ctx_i[fe_beat_i.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sector_q <= 1'b0;
      par_q       <= 1'b0;
      first_q     <= 1'b0;
      seq_q       <= '0;
    end else if (flush_i) begin
      in_sector_q <= 1'b0;
      first_q     <= 1'b0;
      seq_q       <= '0;
    end else begin
      if (sector_open) begin
        in_sector_q <= 1'b1;
        par_q       <= !par_q;
        first_q     <= 1'b1;
      end else if (beat_data) begin
        first_q <= 1'b0;
        if (fe_beat_i.eos) begin
          in_sector_q <= 1'b0;
        end
      end
      if (sector_open || beat_empty) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // Per-sector sets and the bin in force of each
  est_set_t [1:0] set_q;
  logic [1:0][BankW-1:0] bin_q;

  // Words of a new sector, read while its first beats wait in the delay line
  logic ld_busy_q;
  logic [2:0] ld_idx_q;
  logic ld_set_q;
  logic ld_copy_q;
  logic ld_srtr_q;
  logic ld_req;
  logic [2:0] ld_idx;
  logic ld_set;
  logic [ThrWordW-1:0] ld_addr;
  logic ld_rd_valid_q;
  logic [2:0] ld_rd_idx_q;
  logic ld_rd_set_q;

  assign ld_req = sector_open || ld_busy_q;
  assign ld_idx = ld_busy_q ? ld_idx_q : '0;
  assign ld_set = ld_busy_q ? ld_set_q : !par_q;

  always_comb begin
    unique case (ld_idx)
      3'd0, 3'd1, 3'd2, 3'd3: ld_addr = WordDec + ThrWordW'(ld_idx);
      3'd4: ld_addr = WordCross;
      3'd5: ld_addr = WordOwn;
      default: ld_addr = ld_srtr_q ? WordSrtr : WordHyst;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_busy_q     <= 1'b0;
      ld_idx_q      <= '0;
      ld_set_q      <= 1'b0;
      ld_copy_q     <= 1'b0;
      ld_srtr_q     <= 1'b0;
      ld_rd_valid_q <= 1'b0;
      ld_rd_idx_q   <= '0;
      ld_rd_set_q   <= 1'b0;
    end else if (flush_i) begin
      ld_busy_q     <= 1'b0;
      ld_rd_valid_q <= 1'b0;
    end else begin
      ld_rd_valid_q <= ld_req;
      ld_rd_idx_q   <= ld_idx;
      ld_rd_set_q   <= ld_set;
      if (sector_open) begin
        ld_set_q  <= !par_q;
        ld_copy_q <= open_ctx.table_copy;
        ld_srtr_q <= (open_ctx.desc.mode == ModeSrtr);
      end
      if (ld_req) begin
        ld_busy_q <= (ld_idx != 3'(SetWords - 1));
        ld_idx_q  <= ld_idx + 1'b1;
      end
    end
  end

  // Decision, which takes the table port only when the loader leaves it
  logic eng_req;
  logic [ThrWordW-1:0] eng_addr;
  logic eng_copy;
  logic close_valid_q;
  est_close_t close_q;
  logic res_valid;
  logic res_par;
  logic [BankW-1:0] res_bin;
  logic dec_busy;
  logic dec_par;

  assign thr_req_o  = ld_req || eng_req;
  assign thr_copy_o = ld_req ? (ld_busy_q ? ld_copy_q : open_ctx.table_copy) : eng_copy;
  assign thr_addr_o = ld_req ? ld_addr : eng_addr;

  always_ff @(posedge clk_i) begin
    if (sector_open) begin
      set_q[!par_q].dual       <= (open_ctx.desc.mode == ModeDual);
      set_q[!par_q].srtr       <= (open_ctx.desc.mode == ModeSrtr);
      set_q[!par_q].bank_auto  <= open_ctx.desc.bank_auto;
      set_q[!par_q].bank_init  <= open_ctx.desc.bank_init;
      set_q[!par_q].table_copy <= open_ctx.table_copy;
      set_q[!par_q].has_slot   <= fe_beat_i.has_slot;
      set_q[!par_q].slot       <= fe_beat_i.slot;
      set_q[!par_q].seq        <= seq_q;
    end

    if (ld_rd_valid_q) begin
      unique case (ld_rd_idx_q)
        3'd0, 3'd1, 3'd2, 3'd3: begin
          for (int k = 0; k < 3; k++) begin
            set_q[ld_rd_set_q].dec[ld_rd_idx_q[1]][ld_rd_idx_q[0]][k] <= thr_rdata_i[8*k+:DecTapW];
          end
        end
        3'd4: begin
          set_q[ld_rd_set_q].near_c <= thr_rdata_i[7:0];
          set_q[ld_rd_set_q].near_s <= thr_rdata_i[15:8];
          set_q[ld_rd_set_q].far_c  <= thr_rdata_i[23:16];
          set_q[ld_rd_set_q].far_s  <= thr_rdata_i[31:24];
        end
        3'd5: begin
          set_q[ld_rd_set_q].own_c <= thr_rdata_i[7:0];
          set_q[ld_rd_set_q].own_s <= thr_rdata_i[15:8];
        end
        default: set_q[ld_rd_set_q].hyst <= thr_rdata_i[ThrW-1:0];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (sector_open) begin
      bin_q[!par_q] <= open_ctx.desc.bank_init;
    end
    if (res_valid) begin
      bin_q[res_par] <= res_bin;
    end
  end

  // Delay line
  est_beat_t in_beat;
  logic [InDelay-1:0] dl_valid_q;
  est_beat_t [InDelay-1:0] dl_q;

  always_comb begin
    in_beat.first = first_q;
    in_beat.eos   = fe_beat_i.eos;
    in_beat.par   = par_q;
    in_beat.ncol  = fe_beat_i.ncol;
    in_beat.col   = fe_beat_i.col;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= '0;
    end else if (flush_i) begin
      dl_valid_q <= '0;
    end else begin
      dl_valid_q <= {dl_valid_q[InDelay-2:0], beat_data};
    end
  end

  always_ff @(posedge clk_i) begin
    dl_q <= {dl_q[InDelay-2:0], in_beat};
  end

  // Beats that the elastic buffer dropped. A cut sector decides no window from its first dropped
  // beat on, so it gives bank entries only for the segments the buffer kept. The flag runs beside
  // the stages, which all advance every clock.
  logic [InDelay-1:0] dl_drop_q;
  logic z_drop;
  logic z_drop_keep_q;
  logic [4:0] drop_pipe_q;
  logic b_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_drop_q     <= '0;
      z_drop_keep_q <= 1'b0;
      drop_pipe_q   <= '0;
    end else if (flush_i) begin
      dl_drop_q     <= '0;
      z_drop_keep_q <= 1'b0;
      drop_pipe_q   <= '0;
    end else begin
      dl_drop_q   <= {dl_drop_q[InDelay-2:0], beat_data && drop_i};
      drop_pipe_q <= {drop_pipe_q[3:0], z_drop};
      if (dl_valid_q[InDelay-1]) begin
        z_drop_keep_q <= dl_drop_q[InDelay-1];
      end
    end
  end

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

  assign z_beat = dl_q[InDelay-1];
  assign z_tail = tail_q;
  assign z_step = dl_valid_q[InDelay-1] || tail_q;
  assign z_drop = z_tail ? z_drop_keep_q : dl_drop_q[InDelay-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else if (flush_i) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= dl_valid_q[InDelay-1] && z_beat.eos;
    end
  end

  logic z_par_q;
  logic z_first;

  assign z_first = !z_tail && z_beat.first;
  always_ff @(posedge clk_i) begin
    if (dl_valid_q[InDelay-1]) begin
      z_par_q <= z_beat.par;
    end
  end

  logic z_par;

  assign z_par = z_tail ? z_par_q : z_beat.par;
  assign z_set = set_q[z_par];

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

  assign e_set = set_q[e_par_q];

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

  assign f_set = set_q[f_par_q];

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

  logic s_step_q;
  logic s_first_q;
  logic s_par_q;
  logic s_push_col_q;
  logic [StepW-1:0] s_step_idx_q;
  logic signed [1:0][3:0][ProductW-1:0] s_prod_q;
  logic [3:0] s_erase_q;
  logic s_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_step_q <= 1'b0;
    end else if (flush_i) begin
      s_step_q <= 1'b0;
    end else begin
      s_step_q <= f_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_step_q) begin
      s_first_q    <= f_first_q;
      s_par_q      <= f_par_q;
      s_step_idx_q <= f_step_idx_q;
      s_prod_q     <= f_prod;
      s_complete_q <= f_valid_q[1];
      s_push_col_q <= !f_tail_q && f_valid_q[2];
      for (int i = 0; i < 4; i++) begin
        s_erase_q[i] <= f_excl_q[i];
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
      b_drop_q     <= drop_pipe_q[4];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
    end else if (flush_i) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= b_close_q;
    end
  end

  logic b_decides;

  assign b_decides = set_q[b_par_q].dual || set_q[b_par_q].srtr;

  always_ff @(posedge clk_i) begin
    if (b_close_q) begin
      close_q.par    <= b_par_q;
      close_q.decide <= b_decides && b_complete_q && !b_erased_q && !b_drop_q;
      close_q.push   <= b_push_q && set_q[b_par_q].bank_auto && !b_drop_q;
      close_q.seg    <= b_seg_q;
      close_q.bn     <= b_total[0];
      close_q.bf     <= b_total[1];
    end
  end

  srdc_offset_dec u_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .close_valid_i(close_valid_q),
      .close_i      (close_q),
      .set_i        (set_q[close_q.par]),
      .bin_i        (bin_q[close_q.par]),
      .port_free_i  (!ld_req),
      .req_o        (eng_req),
      .copy_o       (eng_copy),
      .addr_o       (eng_addr),
      .rdata_i      (thr_rdata_i),
      .res_valid_o  (res_valid),
      .res_par_o    (res_par),
      .res_bin_o    (res_bin),
      .report_o     (bin_o),
      .report_slot_o(bin_slot_o),
      .report_bin_o (bin_value_o),
      .bank_valid_o (bank_valid_o),
      .bank_o       (bank_o),
      .bank_pop_i   (bank_pop_i),
      .busy_o       (dec_busy),
      .busy_par_o   (dec_par)
  );

  `SRDC_ASSERT(PortGranted, thr_req_o |-> thr_gnt_i, clk_i, rst_ni)
  `SRDC_ASSERT(NoOpenDuringLoad, sector_open |-> !ld_busy_q, clk_i, rst_ni)
  `SRDC_ASSERT(DataInsideSector, beat_data |-> in_sector_q, clk_i, rst_ni)
  `SRDC_ASSERT(TailSlotFree, tail_q |-> !dl_valid_q[InDelay-1], clk_i, rst_ni)
  `SRDC_ASSERT(WordsBeforeSlicer,
               (z_step && ld_rd_valid_q) |-> (ld_rd_set_q != z_par || ld_rd_idx_q > 3'd3), clk_i,
               rst_ni)
  `SRDC_ASSERT(
      WordsBeforeResidual,
      (e_step_q && ld_rd_valid_q) |-> (ld_rd_set_q != e_par_q || ld_rd_idx_q == 3'(SetWords - 1)),
      clk_i, rst_ni)
  `SRDC_ASSERT(NoOpenOverDecision, (sector_open && dec_busy) |-> (dec_par == par_q), clk_i, rst_ni)

endmodule
