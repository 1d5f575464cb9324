// Survivor bank exclusivity of srdc_sova
module srdc_sova_formal
  import srdc_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_i,
    input logic                     stp_valid_i,
    input logic                     stp_pad_i,
    input surv_t    [NumStates-1:0] stp_row_i,
    input logic                     stp_erase_i,
    input logic     [   StateW-1:0] stp_best_i,
    input logic                     stp_first_i,
    input seg_hdr_t                 stp_hdr_i,
    input logic                     stp_last_i,
    input logic                     ob_re_i,
    input logic     [          7:0] ob_raddr_i,
    input logic                     ob_blk_read_i
);
  `include "srdc_formal.svh"

  logic [ColsPerBeat*NumTracks*8-1:0] ob_rdata;
  logic ob_blk_done;
  logic [$clog2(BlockLen):0] ob_blk_ncol;
  logic ob_blk_seg_last;
  logic ob_room;
  logic overrun;

  srdc_sova u_sova (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .stp_valid_i      (stp_valid_i),
      .stp_pad_i        (stp_pad_i),
      .stp_row_i        (stp_row_i),
      .stp_erase_i      (stp_erase_i),
      .stp_best_i       (stp_best_i),
      .stp_first_i      (stp_first_i),
      .stp_hdr_i        (stp_hdr_i),
      .stp_last_i       (stp_last_i),
      .ob_re_i          (ob_re_i),
      .ob_raddr_i       (ob_raddr_i),
      .ob_rdata_o       (ob_rdata),
      .ob_blk_done_o    (ob_blk_done),
      .ob_blk_ncol_o    (ob_blk_ncol),
      .ob_blk_seg_last_o(ob_blk_seg_last),
      .ob_blk_read_i    (ob_blk_read_i),
      .ob_room_o        (ob_room),
      .overrun_o        (overrun)
  );

  `FORMAL_START(clk_i, rst_ni)

  // At most one of the ACS write, the seek read and the decode read per bank and clock
  logic [3:0] write, seek, decode;

  assign write  = u_sova.bank_write;
  assign seek   = u_sova.bank_seek;
  assign decode = u_sova.bank_decode;

`ifndef CONTROL
  `FORMAL_ASSERT(OneAgentPerBank, ((write & seek) | (write & decode) | (seek & decode)) == '0,
                 clk_i, rst_ni)
`else
  // Control run: the banks are written, so a check that says otherwise must fail
  `FORMAL_ASSERT(NoBankWritten, write == '0, clk_i, rst_ni)
`endif

endmodule
