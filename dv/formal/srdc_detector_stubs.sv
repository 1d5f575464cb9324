// Port-only stand-ins for the units around the dispatch logic of srdc_detector. The formal script
// turns their undriven outputs into free inputs.
module srdc_engine_inbuf
  import srdc_pkg::*;
#(
    parameter int unsigned HdrDepth = 4,
    parameter int unsigned LoadW = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       wr_valid_i,
    input  eq_col_t  [ColsPerBeat-1:0] wr_col_i,
    input  logic     [      NcolW-1:0] wr_ncol_i,
    input  logic                       wr_sos_i,
    input  logic                       wr_eos_i,
    output logic                       wr_overrun_o,
    input  logic                       hdr_push_i,
    input  seg_hdr_t                   hdr_i,
    output logic                       hdr_full_o,
    output logic     [      LoadW-1:0] load_o,
    output logic                       col_valid_o,
    input  logic                       col_ready_i,
    output eq_col_t                    col_o,
    output logic                       col_sos_o,
    output seg_hdr_t                   hdr_o,
    output logic                       col_eos_o
);
endmodule

module srdc_engine
  import srdc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     blk_room_i,
    input  logic                     col_valid_i,
    output logic                     col_ready_o,
    input  eq_col_t                  col_i,
    input  logic                     col_sos_i,
    input  seg_hdr_t                 hdr_i,
    input  logic                     col_eos_i,
    output logic                     stp_valid_o,
    output logic                     stp_pad_o,
    output surv_t    [NumStates-1:0] stp_row_o,
    output logic                     stp_erase_o,
    output logic     [   StateW-1:0] stp_best_o,
    output logic                     stp_first_o,
    output seg_hdr_t                 stp_hdr_o,
    output logic                     stp_last_o
);
endmodule

module srdc_sova
  import srdc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     stp_valid_i,
    input  logic                     stp_pad_i,
    input  surv_t    [NumStates-1:0] stp_row_i,
    input  logic                     stp_erase_i,
    input  logic     [   StateW-1:0] stp_best_i,
    input  logic                     stp_first_i,
    input  seg_hdr_t                 stp_hdr_i,
    input  logic                     stp_last_i,
    input  logic                     ob_re_i,
    input  logic     [          7:0] ob_raddr_i,
    output logic     [AxisDataW-1:0] ob_rdata_o,
    output logic                     ob_blk_done_o,
    output logic     [          6:0] ob_blk_ncol_o,
    output logic                     ob_blk_seg_last_o,
    input  logic                     ob_blk_read_i,
    output logic                     ob_room_o,
    output logic                     overrun_o
);
endmodule

module srdc_reassembly
  import srdc_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      rec_valid_i,
    input  dispatch_t                                 rec_i,
    output logic                                      rec_pop_o,
    input  logic      [NumEngines-1:0]                ob_blk_done_i,
    input  logic      [NumEngines-1:0][          6:0] ob_blk_ncol_i,
    input  logic      [NumEngines-1:0]                ob_blk_seg_last_i,
    output logic      [NumEngines-1:0]                ob_re_o,
    output logic      [NumEngines-1:0][          7:0] ob_raddr_o,
    input  logic      [NumEngines-1:0][AxisDataW-1:0] ob_rdata_i,
    output logic      [NumEngines-1:0]                ob_blk_read_o,
    output logic                                      push_o,
    output logic      [ AxisDataW-1:0]                push_data_o,
    output logic      [ AxisKeepW-1:0]                push_keep_o,
    output logic                                      push_last_o,
    output logic      [      TagW-1:0]                push_tag_o,
    output status_t                                   push_status_o,
    output logic                                      push_has_slot_o,
    output logic      [     SlotW-1:0]                push_slot_o,
    input  logic                                      close_ready_i
);
endmodule

module srdc_out_fifo
  import srdc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         push_i,
    input  logic         [AxisDataW-1:0] push_data_i,
    input  logic         [AxisKeepW-1:0] push_keep_i,
    input  logic                         push_last_i,
    input  logic         [     TagW-1:0] push_tag_i,
    input  status_t                      push_status_i,
    input  logic                         push_has_slot_i,
    input  logic         [    SlotW-1:0] push_slot_i,
    output logic                         close_ready_o,
    input  logic                         raise_i,
    input  logic         [    SlotW-1:0] raise_slot_i,
    input  status_t                      raise_status_i,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic         [AxisDataW-1:0] m_axis_tdata_o,
    output logic         [AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                         m_axis_tlast_o,
    output logic         [AxisUserW-1:0] m_axis_tuser_o,
    output logic                         sector_done_o,
    output sector_done_t                 sector_done_info_o,
    output logic         [          2:0] overflow_cols_o,
    input  logic                         flush_req_i,
    output logic                         flush_ack_o
);
endmodule
