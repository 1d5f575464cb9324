// Shared widths, types and enums of the read channel
package srdc_pkg;

  // Samples and columns
  localparam int unsigned SampleW = 8;
  localparam int unsigned SamplesPerClk = 4;
  localparam int unsigned NumReaders = 2;
  localparam int unsigned NumTracks = 2;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned ColsPerBeat = 4;
  localparam int unsigned NcolW = 3;

  // Sectors and descriptors
  localparam int unsigned TagW = 16;
  localparam int unsigned LenW = 16;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned DescQueueDepth = 4;
  localparam int unsigned MaxInFlight = 32;
  localparam int unsigned StatusW = 8;
  localparam int unsigned SyncPatW = 16;
  localparam int unsigned SyncLenCols = 16;

  // Segments
  localparam int unsigned SegBody = 1024;
  localparam int unsigned SegWarmup = 64;
  localparam int unsigned SegTail = 64;
  localparam int unsigned SegMaxCols = SegWarmup + SegBody + SegTail;
  localparam int unsigned SegIdxW = 6;
  localparam int unsigned BodyLenW = 11;
  localparam int unsigned TailLenW = 7;
  localparam int unsigned BlockLen = 64;

  // Equalizer and bank table
  localparam int unsigned NumBanks = 16;
  localparam int unsigned BankW = 4;
  localparam int unsigned EqTaps = 12;
  localparam int unsigned EqLead = 6;
  localparam int unsigned EqHistCols = 8;
  localparam int unsigned CoefW = 10;
  localparam int unsigned CoefFrac = 8;
  localparam int unsigned NumCoefs = NumTracks * NumLanes * EqTaps;
  localparam int unsigned YW = 8;
  localparam int unsigned TapW = 7;
  localparam int unsigned NpW = 6;
  localparam int unsigned NpFrac = 5;
  localparam int unsigned BankEntryWords = 32;

  // Detector arithmetic
  localparam int unsigned NumEngines = 4;
  localparam int unsigned EngineW = 2;
  localparam int unsigned NumStates = 16;
  localparam int unsigned StateW = 4;
  localparam int unsigned IdealW = 10;
  localparam int unsigned NoiseW = 11;
  localparam int unsigned ResW = 7;
  localparam int unsigned SqW = 13;
  localparam int unsigned BmW = 14;
  localparam int unsigned PmW = 16;
  localparam int unsigned DmW = 12;

  // Engine pipeline stages, counted in registers after a column is taken
  localparam int unsigned EngStageCand = 3;
  localparam int unsigned EngStageAcs = 4;
  localparam int unsigned EngStagePm = 5;
  localparam int unsigned EngStageDm = 6;
  localparam int unsigned EngStageOut = 9;
  localparam int unsigned InitPenalty = 4096;
  localparam int unsigned SovaWindow = 16;
  localparam int unsigned LlrW = 6;
  localparam int unsigned LlrMax = 31;
  localparam int unsigned LlrShiftW = 3;

  // AXI4-Stream and APB
  localparam int unsigned AxisDataW = ColsPerBeat * NumTracks * 8;
  localparam int unsigned AxisKeepW = AxisDataW / 8;
  localparam int unsigned AxisUserW = TagW + StatusW;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  typedef enum logic [1:0] {
    ModeConv = 2'd0,
    ModeSrtr = 2'd1,
    ModeDual = 2'd2
  } mode_e;

  // Descriptor mode as the datapath runs it, with 3 taken as dual-reader
  function automatic mode_e datapath_mode(mode_e mode);
    return (mode == ModeConv || mode == ModeSrtr) ? mode : ModeDual;
  endfunction

  // Sector status bits, ORed into the closing beat and the status record
  typedef enum int unsigned {
    StSyncMiss  = 0,
    StDescLate  = 1,
    StTruncated = 2,
    StOverflow  = 3,
    StOverrun   = 4,
    StFlushed   = 5,
    StNoSlot    = 6,
    StAbandoned = 7
  } status_bit_e;

  typedef logic [StatusW-1:0] status_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    mode_e mode;
    logic [LenW-1:0] length;
    logic bank_auto;
    logic [BankW-1:0] bank_init;
    logic lms_en;
    logic last;
  } desc_t;

  // Bank table entry as the equalizer and engines use it
  typedef struct packed {
    logic signed [TapW-1:0] h0;
    logic signed [TapW-1:0] h1;
    logic signed [TapW-1:0] h2;
    logic signed [TapW-1:0] g1;
    logic signed [TapW-1:0] g2;
    logic signed [NpW-1:0]  p1;
    logic signed [NpW-1:0]  p2;
  } target_t;

  typedef logic signed [CoefW-1:0] coef_t;

  // Front-end configuration, latched per sector
  typedef struct packed {
    logic [3:0] bl_shift;
    logic [3:0] gain_shift;
    logic [7:0] gain_init;
    logic signed [7:0] asym;
    logic [7:0] ta_thresh;
    logic [3:0] ta_shift;
    logic [7:0] guard;
    logic [23:0] nco_step;
    logic [3:0] acq_kp_shift;
    logic [3:0] acq_ki_shift;
    logic [3:0] trk_kp_shift;
    logic [3:0] trk_ki_shift;
    logic [15:0] acq_len;
    logic [15:0] preamble_len;
    logic [SyncPatW-1:0] sync_pattern;
    logic [SyncPatW-1:0] sync_mask;
    logic [3:0] sync_tol;
    logic [15:0] sync_win_start;
    logic [15:0] sync_win_len;
    logic [7:0] r1_phase;
    logic [7:0] slip_thresh;
    logic [7:0] slip_len;
  } fe_cfg_t;

  typedef struct packed {
    logic lms_en;
    logic [LlrShiftW-1:0] llr_shift;
  } det_cfg_t;

  // Everything a sector's units look up by slot
  typedef struct packed {
    desc_t desc;
    logic table_copy;
    fe_cfg_t fe;
    det_cfg_t det;
  } ctx_t;

  // Column of the two equalizer lanes
  typedef struct packed {
    logic signed [SampleW-1:0] lane1;
    logic signed [SampleW-1:0] lane0;
    logic erase;
  } lane_col_t;

  // Front end to equalizer, one beat per clock at most, no backpressure
  typedef struct packed {
    lane_col_t [ColsPerBeat-1:0] col;
    logic [NcolW-1:0] ncol;
    logic hist;
    logic sos;
    logic eos;
    logic empty;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
  } fe_beat_t;

  // Equalized column of both tracks
  typedef struct packed {
    logic signed [YW-1:0] y1;
    logic signed [YW-1:0] y0;
    logic erase;
  } eq_col_t;

  typedef struct packed {
    eq_col_t [ColsPerBeat-1:0] col;
    logic [NcolW-1:0] ncol;
    logic sos;
    logic eos;
    logic last;
    status_t status;
  } eq_beat_t;

  // Segment header, passed by value with the first beat of a segment stream
  typedef struct packed {
    logic empty;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
    logic [SegIdxW-1:0] seg_idx;
    logic first;
    logic conv;
    logic [StateW-1:0] init_state;
    logic [LlrShiftW-1:0] llr_shift;
    logic [BankW-1:0] bank;
    target_t [NumTracks-1:0] target;
  } seg_hdr_t;

  // Dispatch-order record, one per segment and one per empty sector
  typedef struct packed {
    logic empty;
    logic [EngineW-1:0] engine;
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
    logic first;
    logic last;
    logic conv;
    logic [BodyLenW-1:0] body_len;
  } dispatch_t;

  // Output byte of one column and track
  typedef struct packed {
    logic hard;
    logic erase;
    logic signed [LlrW-1:0] llr;
  } out_byte_t;

  // Survivor row written by the ACS for one step
  typedef struct packed {
    logic [1:0] dec;
    logic [1:0] rdec;
    logic [DmW-1:0] dm;
  } surv_t;

  // Finished sector as reported to the status FIFO
  typedef struct packed {
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
    logic [LenW-1:0] columns;
  } sector_done_t;

endpackage
