// NCO phase accumulator and instant placement, one clock of samples per cycle
module srdc_nco
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  mark_t                               mark_i,
    input  logic  [              3:1][PosW-1:0] step_nom_i,
    input  logic  [              4:1][PosW-1:0] step_loop_i,
    input  logic  [          MuW-1:0]           r1_phase_i,
    output logic  [SamplesPerClk-1:0]           valid_o,
    output logic  [SamplesPerClk-1:0][     1:0] pos0_o,
    output logic  [SamplesPerClk-1:0][ MuW-1:0] mu0_o,
    output logic  [SamplesPerClk-1:0][     2:0] pos1_o,
    output logic  [SamplesPerClk-1:0][ MuW-1:0] mu1_o,
    output logic  [      SmpIdxW-1:0]           kbase_o,
    output logic  [      SecClkW-1:0]           sec_clk_o,
    output mark_t                               mark_o
);
  `include "srdc_assert.svh"

  localparam logic [PosW-1:0] FourSamples = PosW'(1) << (PhaseFrac + 2);

  logic [PhaseW-1:0] phase_q;
  logic [SecClkW-1:0] sec_clk_q, sec_idx;
  logic [SmpIdxW-1:0] kbase_q, kbase;
  logic [3:0] run_clk_q, run_idx;
  logic running;

  assign running = mark_i.run;
  assign sec_idx = mark_i.sec_start ? '0 : sec_clk_q;
  assign run_idx = mark_i.run_start ? '0 : run_clk_q;
  assign kbase   = mark_i.run_start ? '0 : kbase_q;

  // Step for this clock, nominal until the loop's first error arrives. The
  // choice is registered a clock ahead to keep the compare out of the phase loop.
  logic [4:1][PosW-1:0] step;
  logic use_nom, use_nom_q;
  logic [3:0] run_next;

  assign use_nom  = mark_i.run_start || use_nom_q;
  assign run_next = (&run_idx) ? run_idx : run_idx + 1'b1;

  always_comb begin
    if (use_nom) begin
      step[1] = step_nom_i[1];
      step[2] = step_nom_i[2];
      step[3] = step_nom_i[3];
      step[4] = step_nom_i[2] << 1;
    end else begin
      step = step_loop_i;
    end
  end

  // Instants of this clock
  logic [PosW-1:0] phase_start;
  logic [SamplesPerClk:0][PosW-1:0] pos;
  logic [SamplesPerClk-1:0] in_clk;
  logic [PosW-1:0] phase_next;
  logic [2:0] count;

  assign phase_start = mark_i.run_start ? '0 : PosW'(phase_q);

  always_comb begin
    pos[0] = phase_start;
    for (int j = 1; j <= SamplesPerClk; j++) begin
      pos[j] = phase_start + step[j];
    end
    for (int j = 0; j < SamplesPerClk; j++) begin
      in_clk[j] = running && (pos[j] < FourSamples);
    end
    count = 3'(in_clk[0]) + 3'(in_clk[1]) + 3'(in_clk[2]) + 3'(in_clk[3]);
    phase_next = pos[SamplesPerClk] - FourSamples;
    for (int j = SamplesPerClk - 1; j >= 1; j--) begin
      if (!in_clk[j]) begin
        phase_next = pos[j] - FourSamples;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      sec_clk_q <= '0;
      run_clk_q <= '0;
      use_nom_q <= 1'b1;
      kbase_q   <= '0;
    end else if (flush_i) begin
      phase_q   <= '0;
      sec_clk_q <= '0;
      run_clk_q <= '0;
      use_nom_q <= 1'b1;
      kbase_q   <= '0;
    end else begin
      sec_clk_q <= (&sec_idx) ? sec_idx : sec_idx + 1'b1;
      if (running) begin
        phase_q   <= phase_next[PhaseW-1:0];
        run_clk_q <= run_next;
        use_nom_q <= 32'(run_next) < TimingLag;
        kbase_q   <= kbase + SmpIdxW'(count);
      end
    end
  end

  // Stage B outputs
  logic [SamplesPerClk-1:0][MuW:0] mu1_sum;
  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      mu1_sum[j] = {1'b0, pos[j][PhaseFrac-1-:MuW]} + {1'b0, r1_phase_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= '0;
      mark_o  <= '0;
    end else if (flush_i) begin
      valid_o <= '0;
      mark_o  <= '0;
    end else begin
      valid_o <= in_clk;
      mark_o  <= mark_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      pos0_o[j] <= pos[j][PhaseFrac+1:PhaseFrac];
      mu0_o[j]  <= pos[j][PhaseFrac-1-:MuW];
      pos1_o[j] <= {1'b0, pos[j][PhaseFrac+1:PhaseFrac]} + {2'b0, mu1_sum[j][MuW]};
      mu1_o[j]  <= mu1_sum[j][MuW-1:0];
    end
    kbase_o   <= kbase;
    sec_clk_o <= sec_idx;
  end

  `SRDC_ASSERT(FirstInstantInClock, mark_i.run |-> in_clk[0], clk_i, rst_ni)
  `SRDC_ASSERT(InstantsArePrefix, in_clk[3] |-> in_clk[2] && in_clk[1], clk_i, rst_ni)
  `SRDC_ASSERT(StepAtLeastOne, mark_i.run |-> step[1] >= (PosW'(1) << PhaseFrac), clk_i, rst_ni)
  `SRDC_ASSERT(PhaseBelowStep, mark_i.run |-> phase_next < step[1], clk_i, rst_ni)

endmodule
