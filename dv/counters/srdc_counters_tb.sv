// Counter testbench: the sector counters and the NCO's sector clock count run into their limits
module srdc_counters_tb;
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
  import srdc_fe_pkg::*;

  localparam int unsigned CntMax = (1 << SectorCntW) - 1;
  localparam int unsigned HistMax = (1 << HistW) - 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic clear_i = 1'b0;
  logic [SlotW-1:0] clear_slot_i = '0;
  logic [NumSlots-1:0] live_i = '1;
  logic flush_i = 1'b0;
  logic flush_pending_i = 1'b0;
  logic erase_inc_i = 1'b0;
  logic [SlotW-1:0] erase_slot_i = '0;
  logic [EraseColsW-1:0] erase_cols_i = '0;
  logic slip_i = 1'b0;
  logic [SlotW-1:0] slip_slot_i = '0;
  logic sync_i = 1'b0;
  logic sync_found_i = 1'b0;
  logic [SlotW-1:0] sync_slot_i = '0;
  logic bin_i = 1'b0;
  logic [SlotW-1:0] bin_slot_i = '0;
  logic [BinW-1:0] bin_value_i = '0;
  sector_cnt_t [NumSlots-1:0] cnt_o;

  srdc_sector_counters u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .clear_slot_i   (clear_slot_i),
      .live_i         (live_i),
      .flush_pending_i(flush_pending_i),
      .erase_inc_i    (erase_inc_i),
      .erase_slot_i   (erase_slot_i),
      .erase_cols_i   (erase_cols_i),
      .slip_i         (slip_i),
      .slip_slot_i    (slip_slot_i),
      .sync_i         (sync_i),
      .sync_found_i   (sync_found_i),
      .sync_slot_i    (sync_slot_i),
      .bin_i          (bin_i),
      .bin_slot_i     (bin_slot_i),
      .bin_value_i    (bin_value_i),
      .cnt_o          (cnt_o)
  );

  // NCO idle between sectors, so only its sector clock count moves
  logic [SamplesPerClk-1:0] nco_valid;
  logic [SamplesPerClk-1:0][1:0] nco_pos0;
  logic [SamplesPerClk-1:0][MuW-1:0] nco_mu0;
  logic [SamplesPerClk-1:0][2:0] nco_pos1;
  logic [SamplesPerClk-1:0][MuW-1:0] nco_mu1;
  logic [SmpIdxW-1:0] nco_kbase;
  logic [SecClkW-1:0] sec_clk;
  mark_t nco_mark;

  srdc_nco u_nco (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .mark_i('0),
      .step_nom_i({PosW'(3) << PhaseFrac, PosW'(2) << PhaseFrac, PosW'(1) << PhaseFrac}),
      .step_loop_i({
        PosW'(4) << PhaseFrac, PosW'(3) << PhaseFrac, PosW'(2) << PhaseFrac, PosW'(1) << PhaseFrac
      }),
      .r1_phase_i('0),
      .valid_o(nco_valid),
      .pos0_o(nco_pos0),
      .mu0_o(nco_mu0),
      .pos1_o(nco_pos1),
      .mu1_o(nco_mu1),
      .kbase_o(nco_kbase),
      .sec_clk_o(sec_clk),
      .mark_o(nco_mark)
  );

  int errors = 0;

  task automatic check(bit ok, string what);
    if (!ok) begin
      $display("ERROR %s", what);
      errors++;
    end
  endtask

  // One slot gets every report, and its neighbour must stay clear
  localparam int unsigned Slot = 5;

  initial begin
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // Erased columns, four a beat, past the limit
    erase_inc_i  <= 1'b1;
    erase_slot_i <= SlotW'(Slot);
    erase_cols_i <= 3'd4;
    repeat (CntMax / 4 + 10) @(posedge clk_i);
    erase_cols_i <= 3'd3;
    repeat (4) @(posedge clk_i);
    erase_inc_i <= 1'b0;
    @(posedge clk_i);
    check(cnt_o[Slot].erase_cols == SectorCntW'(CntMax), $sformatf(
          "erased columns %0d, want %0d", cnt_o[Slot].erase_cols, CntMax));

    // Slips past the limit
    slip_i      <= 1'b1;
    slip_slot_i <= SlotW'(Slot);
    repeat (CntMax + 10) @(posedge clk_i);
    slip_i <= 1'b0;
    @(posedge clk_i);
    check(cnt_o[Slot].slips == SectorCntW'(CntMax), $sformatf(
          "slips %0d, want %0d", cnt_o[Slot].slips, CntMax));

    // One histogram bin past its limit, and one bin once
    bin_i       <= 1'b1;
    bin_slot_i  <= SlotW'(Slot);
    bin_value_i <= BinW'(9);
    repeat (HistMax + 10) @(posedge clk_i);
    bin_value_i <= BinW'(2);
    @(posedge clk_i);
    bin_i <= 1'b0;
    @(posedge clk_i);
    check(cnt_o[Slot].hist[9] == HistW'(HistMax), $sformatf(
          "bin 9 holds %0d, want %0d", cnt_o[Slot].hist[9], HistMax));
    check(cnt_o[Slot].hist[2] == 1, $sformatf("bin 2 holds %0d, want 1", cnt_o[Slot].hist[2]));
    check(cnt_o[Slot].bin_valid && cnt_o[Slot].final_bin == BinW'(2), "final bin");

    // Sync result
    sync_i       <= 1'b1;
    sync_found_i <= 1'b1;
    sync_slot_i  <= SlotW'(Slot);
    @(posedge clk_i);
    sync_i <= 1'b0;
    @(posedge clk_i);
    check(cnt_o[Slot].sync_valid && cnt_o[Slot].sync_found, "sync result");
    check(cnt_o[Slot+1] == '0, "neighbouring slot counted");

    // Reports to a slot freed during a pending flush are dropped
    live_i[Slot+1]  <= 1'b0;
    flush_pending_i <= 1'b1;
    erase_inc_i     <= 1'b1;
    erase_slot_i    <= SlotW'(Slot + 1);
    erase_cols_i    <= 3'd4;
    slip_i          <= 1'b1;
    slip_slot_i     <= SlotW'(Slot + 1);
    sync_i          <= 1'b1;
    sync_slot_i     <= SlotW'(Slot + 1);
    bin_i           <= 1'b1;
    bin_slot_i      <= SlotW'(Slot + 1);
    bin_value_i     <= BinW'(7);
    repeat (3) @(posedge clk_i);
    erase_inc_i     <= 1'b0;
    slip_i          <= 1'b0;
    sync_i          <= 1'b0;
    bin_i           <= 1'b0;
    flush_pending_i <= 1'b0;
    live_i[Slot+1]  <= 1'b1;
    @(posedge clk_i);
    check(cnt_o[Slot+1] == '0, "report to a slot that is not live counted");

    // A clear wins over a report in the same clock
    clear_i      <= 1'b1;
    clear_slot_i <= SlotW'(Slot);
    slip_i       <= 1'b1;
    @(posedge clk_i);
    clear_i <= 1'b0;
    slip_i  <= 1'b0;
    @(posedge clk_i);
    check(cnt_o[Slot] == '0, "clear");

    // The sector clock count has run since reset and must hold at its top
    wait (sec_clk == '1);
    repeat (10) @(posedge clk_i);
    check(sec_clk == '1, $sformatf("sector clock count %0d after its top", sec_clk));

    if (errors == 0) $display("PASS counters");
    else $display("FAIL counters: %0d errors", errors);
    $finish;
  end

endmodule
