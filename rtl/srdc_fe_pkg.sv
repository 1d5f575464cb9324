// Front-end widths, latencies and types
package srdc_fe_pkg;

  import srdc_pkg::*;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef sample_t [SamplesPerClk-1:0] clk_samples_t;

  // Ingress
  localparam int signed AgcLevel = 48;
  localparam int unsigned IngressLat = 7;
  localparam int unsigned DistMax = 511;
  localparam int unsigned DistW = 9;

  // NCO, in units of 2^-22 ADC samples
  localparam int unsigned PhaseFrac = 22;
  localparam int unsigned PhaseW = PhaseFrac + 2;
  localparam int unsigned PosW = PhaseW + 3;
  localparam int unsigned MuW = 8;
  localparam int unsigned IntegW = 30;
  localparam int unsigned ErrW = 12;
  localparam int unsigned TimingLag = 12;

  // Run configuration before the first run, in every unit that keeps a copy of it
  localparam fe_cfg_t CfgReset = '0;

  // Sector bookkeeping
  localparam int unsigned SecClkW = 20;
  localparam int unsigned SecSmpW = SecClkW + 2;
  localparam int unsigned SmpIdxW = 20;
  localparam int unsigned AbortGap = 16;
  localparam int unsigned GenW = 4;
  localparam int unsigned MinWinStart = 64;
  localparam int unsigned RingDepth = 32;
  localparam int unsigned RingAddrW = $clog2(RingDepth);

  // Empty packets that wait for the sectors ahead of them, retired descriptors and sectors
  // aborted before their run
  localparam int unsigned EmptyQueueDepth = 16;
  localparam int unsigned RunCountW = 2;

  typedef struct packed {
    logic [TagW-1:0] tag;
    status_t status;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [RunCountW-1:0] after;
  } empty_entry_t;

  // Sector fields from the run start at the ports to the opening in the assembly
  localparam int unsigned OpenQueueDepth = 2;

  typedef struct packed {
    mode_e mode;
    logic [LenW-1:0] length;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
  } sector_id_t;

  // Interpolator taps, the clock's samples with one before and four after
  localparam int unsigned WinLen = SamplesPerClk + 5;

  // Markers that travel with a clock's samples through the ingress
  typedef struct packed {
    logic sec_start;
    logic run_start;
    logic run;
    logic aborted;
    logic fresh;
    logic same_step;
    logic [GenW-1:0] gen;
  } mark_t;

  // One recovered instant of both readers
  typedef struct packed {
    sample_t y1;
    sample_t y0;
    logic f1;
    logic f0;
  } rsample_t;

  function automatic sample_t sat_sample(logic signed [23:0] value);
    if (value > 24'sd127) begin
      return 8'sd127;
    end else if (value < -24'sd128) begin
      return -8'sd128;
    end
    return value[SampleW-1:0];
  endfunction

endpackage
