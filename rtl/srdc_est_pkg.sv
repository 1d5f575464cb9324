// Head-offset estimator widths and types
package srdc_est_pkg;

  import srdc_pkg::*;

  // Windows and sums
  localparam int unsigned WindowBeats = 64;
  localparam int unsigned WinPerSeg = 4;
  localparam int unsigned Boxcar = 7;
  localparam int unsigned StepW = 15;
  localparam int unsigned DecTapW = 5;
  localparam int unsigned WeightW = 8;
  localparam int unsigned ResidW = 12;
  localparam int unsigned ProductW = 11;
  localparam int unsigned PairW = ProductW + 1;
  localparam int unsigned WinSumW = 19;
  localparam int unsigned BoxSumW = 22;

  // A window with more excluded columns than this is erased
  localparam int unsigned MaxExcluded = 128;
  localparam int unsigned ExclW = 9;

  // Thresholds, Q4.12
  localparam int unsigned ThrFrac = 12;
  localparam int unsigned ThrW = 16;
  localparam int unsigned OperandW = ThrW + 1;
  localparam int unsigned MagW = BoxSumW - 1;
  localparam int unsigned CmpW = MagW + OperandW;
  localparam int unsigned NumReads = NumBanks + 1;
  localparam int unsigned ReadIdxW = $clog2(NumReads);

  // Threshold-table words of the estimator
  localparam int unsigned ThrWordW = 6;
  localparam logic [ThrWordW-1:0] WordHyst = 6'd32;
  localparam logic [ThrWordW-1:0] WordDec = 6'd33;
  localparam logic [ThrWordW-1:0] WordOwn = 6'd37;
  localparam logic [ThrWordW-1:0] WordCross = 6'd38;
  localparam logic [ThrWordW-1:0] WordSrtr = 6'd39;
  localparam int unsigned SetWords = 7;

  // SRTR energies, rounded x^2 / 16 and capped to fit a product
  localparam int unsigned EnergyShift = 4;
  localparam int unsigned EnergyMax = 1023;

  // Beats wait this long before the arithmetic, so the new sector's words are in place. Three
  // clocks is the least that lets a data beat right after the history beats find them.
  localparam int unsigned InDelay = 3;

  typedef logic signed [DecTapW-1:0] dec_tap_t;
  typedef logic signed [WeightW-1:0] weight_t;

  // Per-sector words and settings, one copy for each of two sectors in flight
  typedef struct packed {
    dec_tap_t [NumTracks-1:0][NumLanes-1:0][2:0] dec;
    weight_t own_c;
    weight_t own_s;
    weight_t near_c;
    weight_t near_s;
    weight_t far_c;
    weight_t far_s;
    logic [ThrW-1:0] hyst;
    logic dual;
    logic srtr;
    logic bank_auto;
    logic [BankW-1:0] bank_init;
    logic table_copy;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [srdc_eq_pkg::SeqW-1:0] seq;
  } est_set_t;

  // Columns 4j-2 to 4j+3 around a step
  typedef struct packed {
    logic signed [SampleW-1:0] x1;
    logic signed [SampleW-1:0] x0;
    logic erase;
    logic valid;
  } est_col_t;

  // Data beat on its way to the arithmetic
  typedef struct packed {
    logic first;
    logic eos;
    logic par;
    logic [NcolW-1:0] ncol;
    lane_col_t [ColsPerBeat-1:0] col;
  } est_beat_t;

  // Slicer decision, -1, 0 (outside the sector) or +1
  typedef logic signed [1:0] est_dec_t;

  // A finished window as the decision sees it
  typedef struct packed {
    logic par;
    logic decide;
    logic push;
    logic [SegIdxW-1:0] seg;
    logic [BoxSumW-1:0] bn;
    logic [BoxSumW-1:0] bf;
  } est_close_t;

  // Bank of a segment after the first, for the equalizer
  typedef struct packed {
    logic [srdc_eq_pkg::SeqW-1:0] seq;
    logic [SegIdxW-1:0] seg;
    logic [BankW-1:0] bank;
  } seg_bank_t;

endpackage
