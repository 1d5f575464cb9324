// Head-offset estimator
//
// The estimator follows the sectors in the front end's beats, loads each new
// sector's words from the threshold table while its first beats wait in a delay
// line, and keeps the words and the bin in force of two sectors. The column
// products, the window sums and the decision each have their own unit. The
// slicer registers its columns and the sector's taps before it multiplies, so
// the delay line in front of it is one clock shorter.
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
  logic open_dual;
  logic open_srtr;

  assign beat_data = fe_valid_i && !fe_beat_i.empty && !fe_beat_i.hist;
  assign beat_hist = fe_valid_i && !fe_beat_i.empty && fe_beat_i.hist;
  assign beat_empty = fe_valid_i && fe_beat_i.empty;
  assign sector_open = beat_hist && !in_sector_q;
  assign open_ctx = ctx_i[fe_beat_i.slot];

  // Mode as the front end runs it
  assign open_srtr = datapath_mode(open_ctx.desc.mode) == ModeSrtr;
  assign open_dual = datapath_mode(open_ctx.desc.mode) == ModeDual;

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
        ld_srtr_q <= open_srtr;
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
  logic close_valid;
  est_close_t close;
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
      set_q[!par_q].dual       <= open_dual;
      set_q[!par_q].srtr       <= open_srtr;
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
  // beat on, so it gives bank entries only for the segments the buffer kept.
  logic [InDelay-1:0] dl_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_drop_q <= '0;
    end else if (flush_i) begin
      dl_drop_q <= '0;
    end else begin
      dl_drop_q <= {dl_drop_q[InDelay-2:0], beat_data && drop_i};
    end
  end

  // Column products
  logic prod_step;
  logic prod_first;
  logic prod_tail;
  logic prod_par;
  logic [StepW-1:0] prod_step_idx;
  logic [2:1] prod_valid;
  logic [3:0] prod_excl;
  logic signed [1:0][3:0][ProductW-1:0] prod;
  logic prod_drop;

  srdc_offset_products u_products (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(dl_valid_q[InDelay-1]),
      .beat_i      (dl_q[InDelay-1]),
      .beat_drop_i (dl_drop_q[InDelay-1]),
      .sets_i      (set_q),
      .load_valid_i(ld_rd_valid_q),
      .load_idx_i  (ld_rd_idx_q),
      .load_set_i  (ld_rd_set_q),
      .step_o      (prod_step),
      .first_o     (prod_first),
      .tail_o      (prod_tail),
      .par_o       (prod_par),
      .step_idx_o  (prod_step_idx),
      .valid_o     (prod_valid),
      .excl_o      (prod_excl),
      .prod_o      (prod),
      .drop_o      (prod_drop)
  );

  // Window sums
  srdc_offset_windows u_windows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .step_i       (prod_step),
      .first_i      (prod_first),
      .tail_i       (prod_tail),
      .par_i        (prod_par),
      .step_idx_i   (prod_step_idx),
      .valid_i      (prod_valid),
      .excl_i       (prod_excl),
      .prod_i       (prod),
      .drop_i       (prod_drop),
      .sets_i       (set_q),
      .close_valid_o(close_valid),
      .close_o      (close)
  );

  srdc_offset_dec u_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .close_valid_i(close_valid),
      .close_i      (close),
      .set_i        (set_q[close.par]),
      .bin_i        (bin_q[close.par]),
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
  `SRDC_ASSERT(NoOpenOverDecision, (sector_open && dec_busy) |-> (dec_par == par_q), clk_i, rst_ni)

endmodule
