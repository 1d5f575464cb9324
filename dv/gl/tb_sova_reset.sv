// Gate-level reset of srdc_sova from unknown state
`timescale 1ns / 1ps
module tb_sova_reset
  import srdc_pkg::*;
;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 200;
  localparam int unsigned BlkNcolW = $clog2(BlockLen) + 1;
  localparam int unsigned ObAddrW = 8;
  localparam int unsigned ObWordW = ColsPerBeat * NumTracks * 8;

  logic clk = 1'b0;
  logic rst_n;
  logic [ObWordW-1:0] ob_rdata;
  logic ob_blk_done;
  logic [BlkNcolW-1:0] ob_blk_ncol;
  logic ob_blk_seg_last;
  logic overrun;
  int unsigned errors = 0;

  always #0.833 clk = ~clk;

  srdc_sova u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (1'b0),
      .stp_valid_i      (1'b0),
      .stp_pad_i        (1'b0),
      .stp_row_i        ('0),
      .stp_erase_i      (1'b0),
      .stp_best_i       ('0),
      .stp_first_i      (1'b0),
      .stp_hdr_i        ('0),
      .stp_last_i       (1'b0),
      .ob_re_i          (1'b0),
      .ob_raddr_i       ('0),
      .ob_rdata_o       (ob_rdata),
      .ob_blk_done_o    (ob_blk_done),
      .ob_blk_ncol_o    (ob_blk_ncol),
      .ob_blk_seg_last_o(ob_blk_seg_last),
      .ob_blk_read_i    (1'b0),
      .overrun_o        (overrun)
  );

  // Done and overrun must be known in reset and after it. The column count and
  // segment flag are data of the done event, so they only count while done is high.
  task automatic check(input string phase);
    // Icarus misreads $isunknown of a concatenation, so a reduction finds the X
    if ((^{ob_blk_done, overrun}) === 1'bx ||
        (ob_blk_done !== 1'b0 && (^{ob_blk_ncol, ob_blk_seg_last}) === 1'bx)) begin
      errors++;
      if (errors <= 5) begin
        $display("%s: unknown control output done=%b ncol=%b seg_last=%b overrun=%b", phase,
                 ob_blk_done, ob_blk_ncol, ob_blk_seg_last, overrun);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.4 check("reset");

    // Release on a clock edge, as the SoC's reset synchronizer does
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(posedge clk);
      #0.4 check("idle");
    end

    if (errors == 0) begin
      $display("PASS: control outputs known in reset and for %0d clocks after it", IdleCycles);
    end else begin
      $display("FAIL: %0d checks saw unknown control outputs", errors);
    end
    $finish;
  end
endmodule
