// 2D equalizer
//
// Front-end beats go into the elastic buffer, and the sequencing reads each
// sector back as one stream per segment (warm-up, body, tail), so the overlap
// columns pass twice, once with each segment's bank. The FIR equalizes four
// columns of both tracks per clock with the LMS working copy of the bank's
// coefficients, and each segment header carries the bank's targets and
// predictor taps by value.
module srdc_eq2d
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic                                    fe_valid_i,
    input  fe_beat_t                                fe_beat_i,
    input  ctx_t                    [ NumSlots-1:0] ctx_i,
    output logic                                    bank_req_o,
    output logic                                    bank_copy_o,
    output logic                    [BankAddrW-1:0] bank_addr_o,
    input  logic                                    bank_gnt_i,
    input  logic                    [         31:0] bank_rdata_i,
    input  logic                                    seg_bank_valid_i,
    input  srdc_est_pkg::seg_bank_t                 seg_bank_i,
    output logic                                    seg_bank_pop_o,
    output logic                                    eq_valid_o,
    output eq_beat_t                                eq_beat_o,
    output seg_hdr_t                                eq_hdr_o,
    input  logic                                    rec_room_i,
    output logic                                    rec_claim_o,
    output logic                                    eb_lost_o,
    output logic                                    eb_drop_o
);
  `include "srdc_assert.svh"

  logic sec_valid;
  eb_sector_t sec;
  logic sec_pop;
  logic end_valid;
  eb_end_t end_rec;
  logic end_pop;
  logic [PosW-1:0] wr_count;
  logic rd_en;
  logic [EbAddrW-1:0] rd_addr;
  lane_col_t [ColsPerBeat-1:0] rd_data;
  logic keep_valid;
  logic [EbPtrW-1:0] keep_ptr;

  logic load_start;
  logic load_set;
  logic load_copy;
  logic [BankW-1:0] load_bank;
  logic load_busy;
  logic load_done;
  logic load_write;
  logic load_write_set;
  coef_set_t [1:0] coef;
  coef_set_t work_coef;
  logic shift_valid;
  eq_meta_t shift_meta;
  logic shift_set;
  logic win_valid;
  lane_col_t [WinCols-1:0] win;
  target_pair_t [1:0] target;
  logic [1:0] set_busy;
  logic streaming;
  logic stream_set;

  logic tok_valid;
  eq_tok_t tok;

  srdc_elastic_buf u_elastic_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .fe_valid_i  (fe_valid_i),
      .fe_beat_i   (fe_beat_i),
      .sec_valid_o (sec_valid),
      .sec_o       (sec),
      .sec_pop_i   (sec_pop),
      .end_valid_o (end_valid),
      .end_o       (end_rec),
      .end_pop_i   (end_pop),
      .wr_count_o  (wr_count),
      .rd_en_i     (rd_en),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (rd_data),
      .keep_valid_i(keep_valid),
      .keep_ptr_i  (keep_ptr),
      .lost_o      (eb_lost_o),
      .drop_o      (eb_drop_o)
  );

  srdc_eq_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .ctx_i           (ctx_i),
      .sec_valid_i     (sec_valid),
      .sec_i           (sec),
      .sec_pop_o       (sec_pop),
      .end_valid_i     (end_valid),
      .end_i           (end_rec),
      .end_pop_o       (end_pop),
      .wr_count_i      (wr_count),
      .rd_en_o         (rd_en),
      .rd_addr_o       (rd_addr),
      .keep_valid_o    (keep_valid),
      .keep_ptr_o      (keep_ptr),
      .load_start_o    (load_start),
      .load_set_o      (load_set),
      .load_copy_o     (load_copy),
      .load_bank_o     (load_bank),
      .load_busy_i     (load_busy),
      .load_done_i     (load_done),
      .target_i        (target),
      .set_busy_i      (set_busy),
      .streaming_o     (streaming),
      .stream_set_o    (stream_set),
      .tok_valid_o     (tok_valid),
      .tok_o           (tok),
      .seg_bank_valid_i(seg_bank_valid_i),
      .seg_bank_i      (seg_bank_i),
      .seg_bank_pop_o  (seg_bank_pop_o),
      .rec_room_i      (rec_room_i),
      .rec_claim_o     (rec_claim_o)
  );

  srdc_eq_bank u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .load_start_i    (load_start),
      .load_set_i      (load_set),
      .load_copy_i     (load_copy),
      .load_bank_i     (load_bank),
      .load_busy_o     (load_busy),
      .load_done_o     (load_done),
      .load_write_o    (load_write),
      .load_write_set_o(load_write_set),
      .bank_req_o      (bank_req_o),
      .bank_copy_o     (bank_copy_o),
      .bank_addr_o     (bank_addr_o),
      .bank_gnt_i      (bank_gnt_i),
      .bank_rdata_i    (bank_rdata_i),
      .coef_o          (coef),
      .target_o        (target)
  );

  srdc_eq_fir u_fir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .tok_valid_i  (tok_valid),
      .tok_i        (tok),
      .rd_data_i    (rd_data),
      .coef_i       (work_coef),
      .set_busy_o   (set_busy),
      .shift_valid_o(shift_valid),
      .shift_meta_o (shift_meta),
      .shift_set_o  (shift_set),
      .win_valid_o  (win_valid),
      .win_o        (win),
      .eq_valid_o   (eq_valid_o),
      .eq_beat_o    (eq_beat_o),
      .eq_hdr_o     (eq_hdr_o)
  );

  srdc_eq_lms u_lms (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ctx_i        (ctx_i),
      .shift_valid_i(shift_valid),
      .shift_meta_i (shift_meta),
      .shift_set_i  (shift_set),
      .table_i      (coef),
      .win_valid_i  (win_valid),
      .win_i        (win),
      .eq_valid_i   (eq_valid_o),
      .eq_beat_i    (eq_beat_o),
      .eq_hdr_i     (eq_hdr_o),
      .coef_o       (work_coef)
  );

  // A set is never written while a segment streams from it
  `SRDC_ASSERT(
      NoWriteToSetInUse,
      load_write |-> !set_busy[load_write_set] && !(streaming && stream_set == load_write_set),
      clk_i, rst_ni)

  // Segment streams leave in sector and segment order
`ifndef SYNTHESIS
  logic sector_open_q;
  logic [TagW-1:0] sector_tag_q;
  logic [SegIdxW-1:0] last_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_open_q <= 1'b0;
      sector_tag_q  <= '0;
      last_seg_q    <= '0;
    end else if (flush_i) begin
      sector_open_q <= 1'b0;
    end else if (eq_valid_o) begin
      if (eq_beat_o.last) begin
        sector_open_q <= 1'b0;
      end else if (eq_beat_o.sos) begin
        sector_open_q <= 1'b1;
      end
      if (eq_beat_o.sos) begin
        sector_tag_q <= eq_hdr_o.tag;
        last_seg_q   <= eq_hdr_o.seg_idx;
      end
    end
  end

  `SRDC_ASSERT(
      FirstSegmentOpensSector,
      (eq_valid_o && eq_beat_o.sos && (eq_hdr_o.first || eq_hdr_o.empty)) |-> !sector_open_q,
      clk_i, rst_ni)
  `SRDC_ASSERT(
      NextSegmentInOrder,
      (eq_valid_o && eq_beat_o.sos && !eq_hdr_o.first && !eq_hdr_o.empty) |-> (sector_open_q && eq_hdr_o.tag == sector_tag_q && eq_hdr_o.seg_idx == last_seg_q + 1'b1),
      clk_i, rst_ni)
  `SRDC_ASSERT(LastClosesSector, (eq_valid_o && eq_beat_o.last) |-> eq_beat_o.eos, clk_i, rst_ni)

`endif

endmodule
