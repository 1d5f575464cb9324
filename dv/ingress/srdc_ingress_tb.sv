// Ingress testbench: drives the baseline and gain loops into their limits
module srdc_ingress_tb;
  import srdc_pkg::*;
  import srdc_fe_pkg::*;

  localparam int unsigned RunClocks = 400;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic flush_i = 1'b0;
  logic signed [SamplesPerClk-1:0][SampleW-1:0] afe_i = '0;
  logic start_i = 1'b0;
  logic run_i = 1'b0;
  fe_cfg_t cfg_i = '0;
  mark_t mark_i = '0;
  logic freeze_i = 1'b0;
  clk_samples_t z_o;
  logic [SamplesPerClk-1:0] erase_o;
  mark_t mark_o;

  srdc_ingress u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .afe_i   (afe_i),
      .start_i (start_i),
      .run_i   (run_i),
      .cfg_i   (cfg_i),
      .mark_i  (mark_i),
      .freeze_i(freeze_i),
      .z_o     (z_o),
      .erase_o (erase_o),
      .mark_o  (mark_o)
  );

  int errors = 0;

  // Loop extremes seen while running
  logic signed [15:0] base_max, base_min;
  logic [15:0] gain_max, gain_min;
  int erased;

  always @(posedge clk_i) begin
    if (run_i) begin
      if (u_dut.base_q > base_max) base_max = u_dut.base_q;
      if (u_dut.base_q < base_min) base_min = u_dut.base_q;
      if (u_dut.gain_q > gain_max) gain_max = u_dut.gain_q;
      if (u_dut.gain_q < gain_min) gain_min = u_dut.gain_q;
      if (erase_o == '1) erased++;
    end
  end

  task automatic check(bit ok, string what);
    if (!ok) begin
      $display("ERROR %s", what);
      errors++;
    end
  endtask

  // One sector on a constant input
  task automatic run_sector(logic signed [SampleW-1:0] level, logic [3:0] bl_shift,
                            logic [3:0] gain_shift, bit freeze);
    cfg_i = '0;
    cfg_i.bl_shift = bl_shift;
    cfg_i.gain_shift = gain_shift;
    cfg_i.gain_init = 8'd64;
    cfg_i.ta_thresh = 8'd255;
    cfg_i.ta_shift = 4'd4;
    afe_i = {SamplesPerClk{level}};
    freeze_i = freeze;
    base_max = -16'sh8000;
    base_min = 16'sh7fff;
    gain_max = '0;
    gain_min = '1;
    erased = 0;
    @(posedge clk_i);
    start_i <= 1'b1;
    run_i   <= 1'b1;
    @(posedge clk_i);
    start_i <= 1'b0;
    repeat (RunClocks) @(posedge clk_i);
    run_i <= 1'b0;
    repeat (20) @(posedge clk_i);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "base_high";
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);

    case (test_name)
      // A full-scale input with a fast baseline loop overshoots both rails of the baseline
      "base_high": begin
        run_sector(8'sd127, 4'd1, 4'd0, 1'b0);
        check(base_max == 16'sh7fff, $sformatf("baseline peaked at %0d", base_max));
        check(erased > RunClocks / 2, $sformatf("clipped input erased in %0d clocks", erased));
      end
      "base_low": begin
        run_sector(-8'sd128, 4'd1, 4'd0, 1'b0);
        check(base_min == -16'sh8000, $sformatf("baseline bottomed at %0d", base_min));
        check(erased > RunClocks / 2, $sformatf("clipped input erased in %0d clocks", erased));
      end
      // A silent input makes the gain loop climb to its top
      "gain_high": begin
        run_sector(8'sd0, 4'd0, 4'd1, 1'b0);
        check(gain_max == 16'hffff, $sformatf("gain peaked at %0h", gain_max));
        check(erased == 0, $sformatf("unclipped input erased in %0d clocks", erased));
      end
      // A large input and a fast gain loop step the gain below zero
      "gain_low": begin
        run_sector(8'sd100, 4'd0, 4'd1, 1'b0);
        check(gain_min == 16'h0000, $sformatf("gain bottomed at %0h", gain_min));
      end
      // Frozen loops keep their start values
      "freeze": begin
        run_sector(8'sd127, 4'd1, 4'd1, 1'b1);
        check(base_max == 0 && base_min == 0, $sformatf(
              "frozen baseline moved to %0d..%0d", base_min, base_max));
        check(gain_max == 16'h4000 && gain_min == 16'h4000, $sformatf(
              "frozen gain moved to %0h..%0h", gain_min, gain_max));
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
