// Top-level testbench of srdc_top
module srdc_tb_top;
  import srdc_tb_pkg::*;
  import srdc_tb_regs_pkg::*;

  localparam realtime HalfPeriod = 0.8333ns;
  localparam int DrainLimit = 20000;
  // Reset rise after a clock edge, inside the reset input budget
  localparam realtime ResetReleaseDelay = 0.3ns;

  logic clk = 0;
  logic rst_n = 1;
  logic signed [3:0][7:0] afe_r0;
  logic signed [3:0][7:0] afe_r1;
  logic read_gate;
  logic desc_valid;
  logic desc_ready;
  srdc_pkg::desc_t desc;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic [23:0] tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int play_clock;
  bit playing;
  string test_name;
  string out_dir;
  string bank_script;
  string bank_script_alt;
  int seed;
  int errors;
  int afe_fd;
  int records_fd;
  int eq_banks_fd;
  int bins_fd;
  int flush_fd;
  int stream_bank;
  media_plant plant;
  read_plan reads[$];
  int preamble_len = DefaultPreambleLen;

  always #HalfPeriod clk = !clk;

  // Device under test
  srdc_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .afe_r0_i       (afe_r0),
      .afe_r1_i       (afe_r1),
      .read_gate_i    (read_gate),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Models
  srdc_tb_ctrl ctrl (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .play_clock_i(play_clock),
      .read_gate_o (read_gate),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc)
  );

  srdc_tb_sink sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tdata_i (tdata),
      .tkeep_i (tkeep),
      .tlast_i (tlast),
      .tuser_i (tuser)
  );

  srdc_tb_apb apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  srdc_tb_checker packet_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .play_clock_i(play_clock),
      .tvalid_i    (tvalid),
      .tready_i    (tready),
      .tdata_i     (tdata),
      .tkeep_i     (tkeep),
      .tlast_i     (tlast),
      .tuser_i     (tuser)
  );

  // AFE playback and dump
  always @(posedge clk) if (playing) play_clock <= play_clock + 1;

  always @(negedge clk) begin
    if (playing && play_clock < plant.afe_r0.size()) begin
      for (int k = 0; k < 4; k++) begin
        afe_r0[k] <= plant.afe_r0[play_clock][k];
        afe_r1[k] <= plant.afe_r1[play_clock][k];
      end
    end else begin
      afe_r0 <= '0;
      afe_r1 <= '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && afe_fd != 0) begin
      for (int k = 0; k < 4; k++) $fwrite(afe_fd, "%c", afe_r0[k]);
      for (int k = 0; k < 4; k++) $fwrite(afe_fd, "%c", afe_r1[k]);
      $fwrite(afe_fd, "%c", {7'd0, read_gate});
    end
  end

  // Bank of every segment stream at the equalizer's output, which must hold for the whole stream
  always @(posedge clk) begin
    if (rst_n && dut.u_eq2d.eq_valid_o && !dut.u_eq2d.eq_hdr_o.empty) begin
      if (dut.u_eq2d.eq_beat_o.sos) begin
        stream_bank = int'(dut.u_eq2d.eq_hdr_o.bank);
        if (eq_banks_fd != 0)
          $fwrite(
              eq_banks_fd,
              "%0d %0d %0d\n",
              dut.u_eq2d.eq_hdr_o.tag,
              dut.u_eq2d.eq_hdr_o.seg_idx,
              stream_bank
          );
      end else if (int'(dut.u_eq2d.eq_hdr_o.bank) != stream_bank) begin
        $error("segment %0d of tag %0d changes bank from %0d to %0d", dut.u_eq2d.eq_hdr_o.seg_idx,
               dut.u_eq2d.eq_hdr_o.tag, stream_bank, dut.u_eq2d.eq_hdr_o.bank);
        errors++;
      end
    end
  end

  // Bin in force after every deciding window, by tag
  always @(posedge clk) begin
    if (rst_n && dut.bin && bins_fd != 0)
      $fwrite(bins_fd, "%0d %0d %0d\n", play_clock, dut.ctx[dut.bin_slot].desc.tag, dut.bin_value);
  end

  // Clock of every datapath clear, which ends the flush that the model cannot time
  always @(posedge clk) begin
    if (rst_n && dut.flush && flush_fd != 0) $fwrite(flush_fd, "%0d\n", apb.clock);
  end

  // Nothing is accepted or offered while in reset
  always @(posedge clk) begin
    if (!rst_n && (desc_ready || pready || irq || tvalid)) begin
      $error("desc_ready %0b pready %0b irq %0b tvalid %0b during reset", desc_ready, pready, irq,
             tvalid);
      errors++;
    end
  end

  // Dumps restart at every reset release, so clock 0 is the first clock after it
  task automatic open_dumps();
    if (afe_fd != 0) $fclose(afe_fd);
    if (ctrl.log_fd != 0) $fclose(ctrl.log_fd);
    if (apb.log_fd != 0) $fclose(apb.log_fd);
    if (sink.log_fd != 0) $fclose(sink.log_fd);
    if (records_fd != 0) $fclose(records_fd);
    if (eq_banks_fd != 0) $fclose(eq_banks_fd);
    if (bins_fd != 0) $fclose(bins_fd);
    if (flush_fd != 0) $fclose(flush_fd);
    afe_fd = $fopen({out_dir, "/afe.bin"}, "wb");
    ctrl.log_fd = $fopen({out_dir, "/desc.txt"}, "w");
    apb.log_fd = $fopen({out_dir, "/apb.txt"}, "w");
    sink.log_fd = $fopen({out_dir, "/out.txt"}, "w");
    records_fd = $fopen({out_dir, "/records.txt"}, "w");
    eq_banks_fd = $fopen({out_dir, "/eq_banks.txt"}, "w");
    bins_fd = $fopen({out_dir, "/bins.txt"}, "w");
    flush_fd = $fopen({out_dir, "/flush.txt"}, "w");
    if (afe_fd == 0 || ctrl.log_fd == 0 || apb.log_fd == 0 || sink.log_fd == 0 || records_fd == 0 ||
        flush_fd == 0)
      $fatal(1, "cannot open the dump files in %s", out_dir);
  endtask

  task automatic close_dumps();
    $fclose(afe_fd);
    $fclose(ctrl.log_fd);
    $fclose(apb.log_fd);
    $fclose(sink.log_fd);
    $fclose(records_fd);
    $fclose(eq_banks_fd);
    $fclose(bins_fd);
    $fclose(flush_fd);
    afe_fd = 0;
    records_fd = 0;
    eq_banks_fd = 0;
    bins_fd = 0;
    flush_fd = 0;
    ctrl.log_fd = 0;
    apb.log_fd = 0;
    sink.log_fd = 0;
  endtask

  `include "srdc_tb_setup.svh"
  `include "srdc_tb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("banks=%s", bank_script)) bank_script = "";
    if (!$value$plusargs("banks_alt=%s", bank_script_alt)) bank_script_alt = bank_script;
    void'($value$plusargs("drop=%d", sink.drop_pct));
    $display("test %s seed %0d", test_name, seed);
    plant = new(longint'(seed));
    ctrl.plant = plant;
    packet_check.accepted = ctrl.accepted;
    sink.seed(longint'(seed) * 7 + 3);
    afe_r0 = '0;
    afe_r1 = '0;

    // A falling edge on the reset, because a reset low from time zero never triggers the flops
    #(HalfPeriod / 4);
    rst_n = 0;
    if (test_name == "short_reset") begin
      repeat (1 + seed % 3) @(posedge clk);
      #(ResetReleaseDelay);
    end else begin
      repeat (5) @(negedge clk);
    end
    rst_n = 1;
    open_dumps();
    run_test();
    finish_test();
  end

  // Playback of the planned reads, then drain with a watchdog
  task automatic play_reads();
    if (plant.col_bits.size() == 0) plant.write_media(reads);
    plant.sample_media(reads);
    setup_registers();
    foreach (reads[r]) ctrl.plan_read(reads[r]);
    write_plan();
    $display("plant: %0d clocks, %0d reads", plant.gate.size(), reads.size());
    play_clock = 0;
    playing = 1;
  endtask

  // Written bits and positions, for debugging a failing test
  task automatic write_plan();
    int fd = $fopen({out_dir, "/plan.txt"}, "w");
    $fwrite(fd, "play_start %0d freq_offset %f preamble %0d\n", apb.clock, plant.freq_offset,
            preamble_len);
    foreach (reads[r]) begin
      $fwrite(fd, "read rise %0d fall %0d\n", reads[r].rise_clock, reads[r].fall_clock);
      foreach (reads[r].sectors[s]) begin
        sector_plan sector = reads[r].sectors[s];
        $fwrite(fd, "sector %0d mode %0d length %0d rate %f first_col %0d data_col %0d start %0d\n",
                sector.tag, sector.mode, sector.length, sector.rate, sector.first_col,
                sector.data_col, sector.start_clock);
        foreach (sector.bits[c]) $fwrite(fd, "%0d", sector.bits[c]);
        $fwrite(fd, "\n");
      end
    end
    $fclose(fd);
  endtask

  task automatic wait_play_clock(int target);
    while (play_clock < target) @(posedge clk);
  endtask

  task automatic drain();
    int outstanding;
    wait_play_clock(plant.gate.size());
    packet_check.last_progress = play_clock;
    forever begin
      @(posedge clk);
      outstanding = ctrl.accepted.items.size() + ctrl.pending.size() - packet_check.packets;
      if (outstanding == 0 && !tvalid) break;
      if (play_clock - packet_check.last_progress > DrainLimit) begin
        $error("watchdog: no beat for %0d clocks with %0d packets outstanding", DrainLimit,
               outstanding);
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    playing = 0;
  endtask

  task automatic finish_test();
    int total;
    packet_check.report();
    close_dumps();
    total = errors + packet_check.errors + sink.errors + apb.errors;
    $display("%0d beats, %0d errors", sink.beats, total);
    // A failed test ends with $finish too, because Verilator writes no coverage data after
    // $fatal. The runner passes a test only on the pass line.
    if (total != 0) $display("TEST FAILED: %s", test_name);
    else $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

endmodule
