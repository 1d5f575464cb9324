// Joint detector and output side: segment dispatch, four engines with their input buffers and
// soft-output units, reassembly and the output FIFO
module srdc_detector
  import srdc_pkg::*;
#(
    parameter int unsigned RecDepth = MaxInFlight + 16,
    parameter int unsigned HdrDepth = 4,
    localparam int unsigned LoadW = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Segment streams from the equalizer
    input  logic     eq_valid_i,
    input  eq_beat_t eq_beat_i,
    input  seg_hdr_t eq_hdr_i,
    output logic     rec_room_o,
    input  logic     rec_claim_i,

    // AXI4-Stream master
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [AxisDataW-1:0] m_axis_tdata_o,
    output logic [AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic [AxisUserW-1:0] m_axis_tuser_o,

    // Sector completion, counters and datapath reset
    output logic               sector_done_o,
    output sector_done_t       sector_done_info_o,
    output logic         [2:0] overflow_cols_o,
    output logic               overrun_o,
    output logic               obuf_overrun_o,
    input  logic               flush_req_i,
    output logic               flush_ack_o
);
  `include "srdc_assert.svh"

  // Per-engine wiring
  logic [NumEngines-1:0] wr_valid, wr_overrun, hdr_push, hdr_full;
  logic [NumEngines-1:0][LoadW-1:0] load;

  logic [NumEngines-1:0] col_valid, col_ready, col_sos, col_eos;
  eq_col_t  [NumEngines-1:0] col;
  seg_hdr_t [NumEngines-1:0] col_hdr;

  logic [NumEngines-1:0] stp_valid, stp_pad, stp_erase, stp_first, stp_last;
  surv_t [NumEngines-1:0][NumStates-1:0] stp_row;
  logic [NumEngines-1:0][StateW-1:0] stp_best;
  seg_hdr_t [NumEngines-1:0] stp_hdr;

  logic [NumEngines-1:0] ob_re, ob_blk_done, ob_blk_seg_last, ob_blk_read, ob_overrun, ob_room;
  logic [NumEngines-1:0][7:0] ob_raddr;
  logic [NumEngines-1:0][AxisDataW-1:0] ob_rdata;
  logic [NumEngines-1:0][6:0] ob_blk_ncol;

  // Segment dispatch and dispatch-order records
  logic rec_valid, rec_pop, raise;
  dispatch_t rec;
  logic [SlotW-1:0] raise_slot;
  status_t raise_status;
  eq_col_t [ColsPerBeat-1:0] wr_col;
  logic [NcolW-1:0] wr_ncol;
  logic wr_sos, wr_eos;

  srdc_dispatch #(
      .RecDepth(RecDepth),
      .LoadW   (LoadW)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .eq_valid_i    (eq_valid_i),
      .eq_beat_i     (eq_beat_i),
      .eq_hdr_i      (eq_hdr_i),
      .rec_room_o    (rec_room_o),
      .rec_claim_i   (rec_claim_i),
      .load_i        (load),
      .hdr_full_i    (hdr_full),
      .hdr_push_o    (hdr_push),
      .wr_valid_o    (wr_valid),
      .wr_col_o      (wr_col),
      .wr_ncol_o     (wr_ncol),
      .wr_sos_o      (wr_sos),
      .wr_eos_o      (wr_eos),
      .wr_overrun_i  (wr_overrun),
      .rec_valid_o   (rec_valid),
      .rec_o         (rec),
      .rec_pop_i     (rec_pop),
      .raise_o       (raise),
      .raise_slot_o  (raise_slot),
      .raise_status_o(raise_status),
      .ob_overrun_i  (ob_overrun),
      .overrun_o     (overrun_o),
      .obuf_overrun_o(obuf_overrun_o)
  );

  // Engines
  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine
    srdc_engine_inbuf #(
        .HdrDepth(HdrDepth),
        .LoadW   (LoadW)
    ) u_inbuf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .wr_valid_i  (wr_valid[e]),
        .wr_col_i    (wr_col),
        .wr_ncol_i   (wr_ncol),
        .wr_sos_i    (wr_sos),
        .wr_eos_i    (wr_eos),
        .wr_overrun_o(wr_overrun[e]),
        .hdr_push_i  (hdr_push[e]),
        .hdr_i       (eq_hdr_i),
        .hdr_full_o  (hdr_full[e]),
        .load_o      (load[e]),
        .col_valid_o (col_valid[e]),
        .col_ready_i (col_ready[e]),
        .col_o       (col[e]),
        .col_sos_o   (col_sos[e]),
        .hdr_o       (col_hdr[e]),
        .col_eos_o   (col_eos[e])
    );

    srdc_engine u_engine (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .blk_room_i (ob_room[e]),
        .col_valid_i(col_valid[e]),
        .col_ready_o(col_ready[e]),
        .col_i      (col[e]),
        .col_sos_i  (col_sos[e]),
        .hdr_i      (col_hdr[e]),
        .col_eos_i  (col_eos[e]),
        .stp_valid_o(stp_valid[e]),
        .stp_pad_o  (stp_pad[e]),
        .stp_row_o  (stp_row[e]),
        .stp_erase_o(stp_erase[e]),
        .stp_best_o (stp_best[e]),
        .stp_first_o(stp_first[e]),
        .stp_hdr_o  (stp_hdr[e]),
        .stp_last_o (stp_last[e])
    );

    srdc_sova u_sova (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_i          (flush_i),
        .stp_valid_i      (stp_valid[e]),
        .stp_pad_i        (stp_pad[e]),
        .stp_row_i        (stp_row[e]),
        .stp_erase_i      (stp_erase[e]),
        .stp_best_i       (stp_best[e]),
        .stp_first_i      (stp_first[e]),
        .stp_hdr_i        (stp_hdr[e]),
        .stp_last_i       (stp_last[e]),
        .ob_re_i          (ob_re[e]),
        .ob_raddr_i       (ob_raddr[e]),
        .ob_rdata_o       (ob_rdata[e]),
        .ob_blk_done_o    (ob_blk_done[e]),
        .ob_blk_ncol_o    (ob_blk_ncol[e]),
        .ob_blk_seg_last_o(ob_blk_seg_last[e]),
        .ob_blk_read_i    (ob_blk_read[e]),
        .ob_room_o        (ob_room[e]),
        .overrun_o        (ob_overrun[e])
    );
  end

  // Reassembly and output FIFO
  logic push, push_last, push_has_slot, close_ready;
  logic [AxisDataW-1:0] push_data;
  logic [AxisKeepW-1:0] push_keep;
  logic [TagW-1:0] push_tag;
  status_t push_status;
  logic [SlotW-1:0] push_slot;

  srdc_reassembly u_reassembly (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_pop_o        (rec_pop),
      .ob_blk_done_i    (ob_blk_done),
      .ob_blk_ncol_i    (ob_blk_ncol),
      .ob_blk_seg_last_i(ob_blk_seg_last),
      .ob_re_o          (ob_re),
      .ob_raddr_o       (ob_raddr),
      .ob_rdata_i       (ob_rdata),
      .ob_blk_read_o    (ob_blk_read),
      .push_o           (push),
      .push_data_o      (push_data),
      .push_keep_o      (push_keep),
      .push_last_o      (push_last),
      .push_tag_o       (push_tag),
      .push_status_o    (push_status),
      .push_has_slot_o  (push_has_slot),
      .push_slot_o      (push_slot),
      .close_ready_i    (close_ready)
  );

  srdc_out_fifo u_out_fifo (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .push_i            (push),
      .push_data_i       (push_data),
      .push_keep_i       (push_keep),
      .push_last_i       (push_last),
      .push_tag_i        (push_tag),
      .push_status_i     (push_status),
      .push_has_slot_i   (push_has_slot),
      .push_slot_i       (push_slot),
      .close_ready_o     (close_ready),
      .raise_i           (raise),
      .raise_slot_i      (raise_slot),
      .raise_status_i    (raise_status),
      .m_axis_tvalid_o   (m_axis_tvalid_o),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (m_axis_tdata_o),
      .m_axis_tkeep_o    (m_axis_tkeep_o),
      .m_axis_tlast_o    (m_axis_tlast_o),
      .m_axis_tuser_o    (m_axis_tuser_o),
      .sector_done_o     (sector_done_o),
      .sector_done_info_o(sector_done_info_o),
      .overflow_cols_o   (overflow_cols_o),
      .flush_req_i       (flush_req_i),
      .flush_ack_o       (flush_ack_o)
  );

  // Engines wait for a free output area, so a block is never dropped
  `SRDC_ASSERT(NoOutputBufferOverrun, ob_overrun == '0, clk_i, rst_ni)

  `SRDC_COVER(CoverEngineWait, ob_room != '1, clk_i, rst_ni)

endmodule
