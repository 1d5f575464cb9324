// Sync-mark search at every sample position of a clock
module srdc_sync_search
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     run_start_i,
    input  logic [SamplesPerClk-1:0] valid_i,
    input  logic [SamplesPerClk-1:0] bit_i,
    input  logic [SamplesPerClk-1:0] in_window_i,
    input  logic [      SmpIdxW-1:0] kbase_i,
    input  logic                     srtr_i,
    input  logic [     SyncPatW-1:0] pattern_i,
    input  logic [     SyncPatW-1:0] mask_i,
    input  logic [              3:0] tol_i,
    output logic                     found_o,
    output logic [      SmpIdxW-1:0] ks_o
);
  `include "srdc_assert.svh"

  localparam int unsigned HistLen = 2 * (SyncPatW - 1);
  localparam int unsigned SeqLen = HistLen + SamplesPerClk;
  localparam int unsigned CountW = $clog2(SyncPatW + 1);

  logic [HistLen-1:0] hist_q, hist_use;
  logic [SeqLen-1:0] seq;

  // Bit i of seq is the i-th oldest, so the newest decision of lane j is
  // bit HistLen + j
  assign hist_use = run_start_i ? '0 : hist_q;
  assign seq = {bit_i, hist_use};

  logic [SamplesPerClk-1:0][SyncPatW-1:0] word;
  logic [SamplesPerClk-1:0] match_d;

  always_comb begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      logic [CountW-1:0] errors;
      for (int i = 0; i < SyncPatW; i++) begin
        word[j][i] = srtr_i ? seq[HistLen+j-2*i] : seq[HistLen+j-i];
      end
      errors = '0;
      for (int i = 0; i < SyncPatW; i++) begin
        if ((word[j][i] != pattern_i[i]) && mask_i[i]) begin
          errors += 1'b1;
        end
      end
      match_d[j] = valid_i[j] && in_window_i[j] && (errors <= CountW'(tol_i));
    end
  end

  // History shift by the number of new decisions
  logic [HistLen-1:0] hist_next;
  always_comb begin
    hist_next = hist_use;
    for (int n = 1; n <= SamplesPerClk; n++) begin
      if (valid_i[n-1]) begin
        hist_next = seq[n+:HistLen];
      end
    end
  end

  // First match of the run
  logic [SamplesPerClk-1:0] match_q;
  logic [SmpIdxW-1:0] kbase_q;
  logic first_q, found_seen_q, seen;
  logic [1:0] lane;
  logic any_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      match_q <= '0;
      first_q <= 1'b0;
    end else if (flush_i) begin
      hist_q  <= '0;
      match_q <= '0;
      first_q <= 1'b0;
    end else begin
      hist_q  <= hist_next;
      match_q <= match_d;
      first_q <= run_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    kbase_q <= kbase_i;
  end

  assign seen = first_q ? 1'b0 : found_seen_q;
  assign any_match = |match_q;

  always_comb begin
    lane = 2'd3;
    for (int j = SamplesPerClk - 1; j >= 0; j--) begin
      if (match_q[j]) begin
        lane = 2'(j);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_seen_q <= 1'b0;
      found_o <= 1'b0;
      ks_o <= '0;
    end else if (flush_i) begin
      found_seen_q <= 1'b0;
      found_o <= 1'b0;
      ks_o <= '0;
    end else begin
      found_seen_q <= seen || any_match;
      found_o <= !seen && any_match;
      if (!seen && any_match) begin
        ks_o <= kbase_q + SmpIdxW'(lane);
      end
    end
  end

  `SRDC_ASSERT(MatchOnValid, |(match_d & ~valid_i) == 1'b0, clk_i, rst_ni)
  `SRDC_ASSERT(FoundIsSeen, found_o |-> found_seen_q, clk_i, rst_ni)

endmodule
