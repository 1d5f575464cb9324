// Types shared by the equalizer submodules
package srdc_eq_pkg;

  import srdc_pkg::*;

  // Elastic buffer, in beats of four lane columns. A segment change holds about 38 beats for the
  // overlap and the FIR reach, and the rest covers about 100 clocks of waiting for a bank at the
  // highest rate.
  localparam int unsigned EbDepth = 128;
  localparam int unsigned EbAddrW = $clog2(EbDepth);
  localparam int unsigned EbPtrW = EbAddrW + 1;
  localparam int unsigned EbSampleW = ColsPerBeat * NumLanes * SampleW;

  // Beat positions inside a sector count the two history beats first, so data
  // beat j sits at position j + HistBeats
  localparam int unsigned PosW = 15;
  localparam int unsigned HistBeats = EqHistCols / ColsPerBeat;
  localparam int unsigned BodyBeats = SegBody / ColsPerBeat;
  localparam int unsigned WarmBeats = SegWarmup / ColsPerBeat;
  localparam int unsigned TailBeats = SegTail / ColsPerBeat;
  localparam int unsigned FirReach = 2;
  localparam int unsigned WinBeats = 2 * FirReach + 1;
  localparam int unsigned WinCols = WinBeats * ColsPerBeat;
  localparam int unsigned SegCntW = SegIdxW + 1;
  localparam int unsigned SeqW = 5;

  // Bank entry words the equalizer loads
  localparam int unsigned CoefWords = NumCoefs / 2;
  localparam int unsigned LoadWords = CoefWords + 2 * NumTracks;
  localparam int unsigned WordW = $clog2(BankEntryWords);
  localparam int unsigned BankAddrW = $clog2(NumBanks * BankEntryWords);

  // FIR arithmetic
  localparam int unsigned ProdW = CoefW + SampleW;
  localparam int unsigned TermsPerCol = NumLanes * EqTaps;
  localparam int unsigned AccW = ProdW + $clog2(TermsPerCol);

  // LMS working copy: 6 fraction bits under each coefficient, updates applied 16 beats on
  localparam int unsigned LmsFrac = 6;
  localparam int unsigned LmsW = CoefW + LmsFrac;
  localparam int unsigned LmsDelay = 16;
  localparam int unsigned LmsNumW = $clog2(LmsDelay);
  localparam int unsigned LmsEpochW = 3;
  localparam int unsigned LmsStepW = 4;
  localparam int unsigned SliceStates = 16;
  localparam int unsigned IsiW = TapW + 3;
  localparam int unsigned ErrW = YW + 3;

  typedef logic [NumCoefs-1:0][CoefW-1:0] coef_set_t;
  typedef logic signed [LmsStepW-1:0] lms_step_t;
  typedef logic signed [LmsW-1:0] lms_acc_t;

  // Input samples an update reads, window columns LmsXLo to LmsXLo + LmsXSpan - 1
  localparam int unsigned LmsXLo = FirReach * ColsPerBeat + EqLead - (EqTaps - 1);
  localparam int unsigned LmsXSpan = ColsPerBeat + EqTaps - 1;

  // Sign as a 2-bit number, -1, 0 or +1
  typedef logic signed [1:0] sgn_t;

  // What an LMS beat carries from the FIR window to its update
  typedef struct packed {
    logic update;
    logic [LmsNumW-1:0] num;
    logic [LmsEpochW-1:0] epoch;
    sgn_t [NumLanes-1:0][LmsXSpan-1:0] x_sign;
  } lms_side_t;
  typedef target_t [NumTracks-1:0] target_pair_t;

  // Sector as the writer saw it start
  typedef struct packed {
    logic empty;
    logic [SeqW-1:0] seq;
    logic [EbPtrW-1:0] base;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
  } eb_sector_t;

  // Sector as the writer saw it end
  typedef struct packed {
    logic [PosW-1:0] nbeats;
    logic [NcolW-1:0] last_ncol;
    status_t status;
  } eb_end_t;

  // What travels with an output beat
  typedef struct packed {
    logic sos;
    logic eos;
    logic last;
    logic [NcolW-1:0] ncol;
    status_t status;
    seg_hdr_t hdr;
  } eq_meta_t;

  // One request from the sequencing to the FIR, issued with the buffer read
  typedef struct packed {
    logic shift;
    logic zero;
    logic lane1_off;
    logic emit;
    logic set;
    eq_meta_t meta;
  } eq_tok_t;

  typedef enum logic [1:0] {
    CtrlIdle    = 2'd0,
    CtrlSegWait = 2'd1,
    CtrlStream  = 2'd2
  } ctrl_state_e;

endpackage
