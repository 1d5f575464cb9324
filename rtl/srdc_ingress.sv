// Ingress conditioning of one reader.
// Each clock's four samples get the baseline subtracted, the gain applied and
// the quadratic MR asymmetry removed, one multiply per stage. The baseline and
// gain loops slice the corrected samples at a fixed level and update once per
// clock, so an update from clock q first reaches clock q + 8. Saturation and a
// low-passed thermal-asperity detector set erasure flags, which are stretched
// by the guard and hold both loops through freeze_i.
module srdc_ingress
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          flush_i,
    input  logic signed  [SamplesPerClk-1:0][SampleW-1:0] afe_i,
    input  logic                                          start_i,
    input  logic                                          run_i,
    // The ingress reads only its own fields of the sector configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_cfg_t                                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mark_t                                         mark_i,
    input  logic                                          freeze_i,
    output clk_samples_t                                  z_o,
    output logic         [SamplesPerClk-1:0]              erase_o,
    output mark_t                                         mark_o
);
  `include "srdc_assert.svh"

  localparam int unsigned Stages = 9;

  // Control pipeline
  logic [Stages:1] start_q;
  logic [Stages:1] live_q;
  mark_t [IngressLat:1] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      live_q  <= '0;
      mark_q  <= '0;
    end else if (flush_i) begin
      start_q <= '0;
      live_q  <= '0;
      mark_q  <= '0;
    end else begin
      start_q <= {start_q[Stages-1:1], start_i};
      live_q  <= start_i ? {{(Stages - 1) {1'b0}}, run_i} : {live_q[Stages-1:1], run_i};
      mark_q  <= {mark_q[IngressLat-1:1], mark_i};
    end
  end

  assign mark_o = mark_q[IngressLat];

  // Input register (stage 1)
  clk_samples_t x1_q;
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      x1_q[i] <= afe_i[i];
    end
  end

  // Saturation flags and clock sum
  logic [SamplesPerClk-1:0] sat2_q, sat3_q, sat4_q;
  logic signed [SampleW+1:0] sum2_q;
  logic signed [SampleW+1:0] sum_d;

  always_comb begin
    sum_d = '0;
    for (int i = 0; i < SamplesPerClk; i++) begin
      sum_d += (SampleW + 2)'(x1_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      sat2_q[i] <= (x1_q[i] == -8'sd128) || (x1_q[i] == 8'sd127);
    end
    sat3_q <= sat2_q;
    sat4_q <= sat3_q;
    sum2_q <= sum_d;
  end

  // Thermal-asperity low-pass
  logic signed [15:0] lp_q;
  logic signed [16:0] lp_diff;
  logic signed [15:0] lp_next;
  logic [15:0] lp_mag;
  logic ta4_q;

  assign lp_diff = 17'(sum2_q <<< 4) - 17'(lp_q);
  assign lp_next = 16'(17'(lp_q) + (lp_diff >>> cfg_i.ta_shift));
  assign lp_mag  = lp_q[15] ? 16'(-lp_q) : 16'(lp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_q  <= '0;
      ta4_q <= 1'b0;
    end else if (flush_i || start_q[1]) begin
      lp_q  <= '0;
      ta4_q <= 1'b0;
    end else begin
      lp_q  <= lp_next;
      ta4_q <= (lp_mag >> 6) > 16'(cfg_i.ta_thresh);
    end
  end

  // Guard extension
  logic [DistW-1:0] dist_q;
  logic [DistW-1:0] dist_run[1:SamplesPerClk];
  logic [SamplesPerClk-1:0] erase_d;
  logic [SamplesPerClk-1:0] erase5_q, erase6_q, erase7_q;

  // Only the asperity flag is extended. A clipped sample is erased alone, because the sync
  // mark, written on every track, clips the ADC and a guard would erase the first data columns.
  logic [DistW:0] dist_sum[SamplesPerClk];

  always_comb begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      dist_sum[i] = {1'b0, dist_q} + (DistW + 1)'(i + 1);
      if (ta4_q) begin
        dist_run[i+1] = '0;
      end else if (dist_sum[i] > (DistW + 1)'(DistMax)) begin
        dist_run[i+1] = DistW'(DistMax);
      end else begin
        dist_run[i+1] = dist_sum[i][DistW-1:0];
      end
      erase_d[i] = sat4_q[i] || (dist_run[i+1] <= DistW'(cfg_i.guard));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q <= DistW'(DistMax);
    end else if (flush_i || start_q[3]) begin
      dist_q <= DistW'(DistMax);
    end else begin
      dist_q <= dist_run[SamplesPerClk];
    end
  end

  always_ff @(posedge clk_i) begin
    erase5_q <= erase_d;
    erase6_q <= erase5_q;
    erase7_q <= erase6_q;
  end

  assign erase_o = erase7_q;

  // Loop state
  logic signed [15:0] base_q;
  logic [15:0] gain_q;

  // Baseline (stage 2)
  logic signed [SampleW:0] u2_q[SamplesPerClk];
  logic signed [SampleW-1:0] base_int;
  assign base_int = base_q[15:8];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      u2_q[i] <= (SampleW + 1)'(x1_q[i]) - (SampleW + 1)'(base_int);
    end
  end

  // Gain (stage 3)
  logic signed [19:0] p3_q[SamplesPerClk];
  logic signed [10:0] gain_mult;
  assign gain_mult = {1'b0, gain_q[15:6]};

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      p3_q[i] <= 20'(u2_q[i]) * 20'(gain_mult);
    end
  end

  // Round and saturate (stage 4)
  sample_t v4_q[SamplesPerClk];
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      logic signed [19:0] rounded;
      rounded = p3_q[i] + 20'sd128;
      v4_q[i] <= sat_sample(24'(rounded >>> 8));
    end
  end

  // Square (stage 5)
  logic [14:0] sq5_q[SamplesPerClk];
  sample_t v5_q[SamplesPerClk];
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      sq5_q[i] <= 15'(16'(v4_q[i]) * 16'(v4_q[i]));
      v5_q[i]  <= v4_q[i];
    end
  end

  // Asymmetry term (stage 6)
  logic signed [23:0] corr6_q[SamplesPerClk];
  sample_t v6_q[SamplesPerClk];
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      corr6_q[i] <= 24'(cfg_i.asym) * 24'($signed({1'b0, sq5_q[i]}));
      v6_q[i] <= v5_q[i];
    end
  end

  // Corrected sample (stage 7)
  clk_samples_t z7_q;
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SamplesPerClk; i++) begin
      z7_q[i] <= sat_sample(24'(v6_q[i]) - (corr6_q[i] >>> 14));
    end
  end

  assign z_o = z7_q;

  // Slicer errors (stage 8)
  logic signed [9:0] err_base_d, err_gain_d;
  logic signed [9:0] err_base8_q, err_gain8_q, err_gain9_q;
  logic freeze8_q, freeze9_q;

  always_comb begin
    err_base_d = '0;
    err_gain_d = '0;
    for (int i = 0; i < SamplesPerClk; i++) begin
      if (z7_q[i][SampleW-1]) begin
        err_base_d += 10'(z7_q[i]) + 10'(AgcLevel);
        err_gain_d += -10'(z7_q[i]) - 10'(AgcLevel);
      end else begin
        err_base_d += 10'(z7_q[i]) - 10'(AgcLevel);
        err_gain_d += 10'(z7_q[i]) - 10'(AgcLevel);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    err_base8_q <= err_base_d;
    err_gain8_q <= err_gain_d;
    err_gain9_q <= err_gain8_q;
    freeze8_q   <= freeze_i;
    freeze9_q   <= freeze8_q;
  end

  // Baseline loop, updated from the clock at stage 8
  logic signed [18:0] base_step;
  logic signed [19:0] base_sum;
  logic base_upd;

  assign base_step = (19'(err_base8_q) <<< 8) >>> cfg_i.bl_shift;
  assign base_sum  = 20'(base_q) + 20'(base_step);
  assign base_upd  = live_q[8] && !freeze8_q && (cfg_i.bl_shift != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (flush_i || start_i) begin
      base_q <= '0;
    end else if (base_upd) begin
      if (base_sum > 20'sd32767) begin
        base_q <= 16'sh7fff;
      end else if (base_sum < -20'sd32768) begin
        base_q <= -16'sh8000;
      end else begin
        base_q <= base_sum[15:0];
      end
    end
  end

  // Gain loop, updated from the clock at stage 9
  logic signed [18:0] gain_step;
  logic signed [19:0] gain_sum;
  logic gain_upd;

  assign gain_step = (19'(err_gain9_q) <<< 8) >>> cfg_i.gain_shift;
  assign gain_sum  = $signed({4'b0, gain_q}) - 20'(gain_step);
  assign gain_upd  = live_q[9] && !freeze9_q && (cfg_i.gain_shift != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= 16'h4000;
    end else if (flush_i) begin
      gain_q <= 16'h4000;
    end else if (start_q[1]) begin
      gain_q <= {cfg_i.gain_init, 8'h00};
    end else if (gain_upd) begin
      if (gain_sum > 20'sd65535) begin
        gain_q <= 16'hffff;
      end else if (gain_sum < 20'sd0) begin
        gain_q <= '0;
      end else begin
        gain_q <= gain_sum[15:0];
      end
    end
  end

  `SRDC_ASSERT(StartIsRun, start_i |-> run_i, clk_i, rst_ni)
  `SRDC_ASSERT(StartsApart, start_i |-> !(|start_q), clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(EraseKnown, erase_o & {SamplesPerClk{live_q[IngressLat]}}, clk_i, rst_ni)

endmodule
