// Register map, status record and per-sector counters
package srdc_regs_pkg;

  import srdc_pkg::*;

  // Identification
  localparam logic [31:0] IdValue = 32'h5352_4443;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Register offsets
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegIntStatus = 16'h0010;
  localparam logic [15:0] RegIntEnable = 16'h0014;
  localparam logic [15:0] RegCntOvfCols = 16'h0040;
  localparam logic [15:0] RegCntOverrun = 16'h0044;
  localparam logic [15:0] RegCntStatLost = 16'h0048;
  localparam logic [15:0] RegCntEbLost = 16'h004C;
  localparam logic [15:0] RegStatWord0 = 16'h0080;
  localparam logic [15:0] RegFeLoop = 16'h0100;
  localparam logic [15:0] RegFeTa = 16'h0104;
  localparam logic [15:0] RegFeNco = 16'h0108;
  localparam logic [15:0] RegFeGains = 16'h010C;
  localparam logic [15:0] RegFeAcq = 16'h0110;
  localparam logic [15:0] RegFeSync = 16'h0114;
  localparam logic [15:0] RegFeSyncWin = 16'h0118;
  localparam logic [15:0] RegFeSyncTol = 16'h011C;
  localparam logic [15:0] RegFeSlip = 16'h0120;
  localparam logic [15:0] RegDet = 16'h0140;
  localparam logic [15:0] BankTableBase = 16'h1000;
  localparam logic [15:0] ThrTableBase = 16'h3000;

  // Tables
  localparam int unsigned BankAddrW = 9;
  localparam int unsigned BankCopyWords = NumBanks * BankEntryWords;
  localparam int unsigned NumBins = 16;
  localparam int unsigned BinW = 4;
  localparam int unsigned ThrAddrW = 6;
  localparam int unsigned ThrCopyWords = 64;
  localparam int unsigned ThrHystWord = 2 * NumBins;
  localparam int unsigned ThrLastWord = ThrHystWord + 22;

  // Control and status bits
  localparam int unsigned CtrlDpReset = 0;
  localparam int unsigned CtrlSwap = 1;
  localparam int unsigned StatusSwapPending = 0;
  localparam int unsigned StatusCopyBusy = 1;
  localparam int unsigned StatusFlushBusy = 2;
  localparam int unsigned StatusPairLost = 3;
  localparam int unsigned StatusLevelLsb = 8;
  localparam int unsigned StatusLost = 16;

  // Interrupt sources
  localparam int unsigned NumIrq = 5;
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqLost = 1;
  localparam int unsigned IrqSwapDone = 2;
  localparam int unsigned IrqShadowFree = 3;
  localparam int unsigned IrqFlushDone = 4;

  // Status FIFO
  localparam int unsigned StatDepth = 16;
  localparam int unsigned StatLevelW = 5;
  localparam int unsigned StatWords = 7;
  localparam int unsigned HistW = 8;
  localparam int unsigned SectorCntW = 16;

  // Counter widths
  localparam int unsigned GlobalCntW = 32;
  localparam int unsigned OvfColsW = 3;
  localparam int unsigned EraseColsW = 3;

  // Per-sector counters kept for every context slot
  typedef struct packed {
    logic [SectorCntW-1:0] erase_cols;
    logic [SectorCntW-1:0] slips;
    logic sync_valid;
    logic sync_found;
    logic bin_valid;
    logic [BinW-1:0] final_bin;
    logic [NumBins-1:0][HistW-1:0] hist;
  } sector_cnt_t;

  // One status FIFO record
  typedef struct packed {
    logic [TagW-1:0] tag;
    status_t status;
    logic [LenW-1:0] columns;
    sector_cnt_t cnt;
  } stat_rec_t;

  // Sector paired with a descriptor and not yet reported
  typedef struct packed {
    logic has_slot;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    status_t status;
  } sector_track_t;

  localparam int unsigned TrackDepth = MaxInFlight;
  localparam int unsigned TrackCountW = $clog2(TrackDepth + 1);
  localparam int unsigned LateCountW = 8;

  typedef enum logic [1:0] {
    FlIdle,
    FlRequest,
    FlPulse,
    FlDrain
  } flush_state_e;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbWait,
    ApbDone
  } apb_state_e;

  // Register images of the scalar configuration
  localparam fe_cfg_t FeCfgReset = '{
      bl_shift: 4'd6,
      gain_shift: 4'd8,
      gain_init: 8'd64,
      asym: 8'sd0,
      ta_thresh: 8'd96,
      ta_shift: 4'd4,
      guard: 8'd16,
      nco_step: 24'h40_0000,
      acq_kp_shift: 4'd7,
      acq_ki_shift: 4'd7,
      trk_kp_shift: 4'd6,
      trk_ki_shift: 4'd7,
      acq_len: 16'd96,
      preamble_len: 16'd256,
      sync_pattern: 16'hA3C5,
      sync_mask: 16'hFFFF,
      sync_tol: 4'd2,
      sync_win_start: 16'd156,
      sync_win_len: 16'd176,
      r1_phase: 8'd0,
      slip_thresh: 8'd50,
      slip_len: 8'd10
  };

  localparam det_cfg_t DetCfgReset = '{lms_en: 1'b1, llr_shift: 3'd4};

  // Status FIFO word w of a record, with the valid flag in word 0
  function automatic logic [ApbDataW-1:0] stat_word(stat_rec_t rec, logic valid, logic [2:0] word);
    logic [ApbDataW-1:0] value;
    value = '0;
    unique case (word)
      3'd0: begin
        value[15:0] = rec.tag;
        value[23:16] = rec.status;
        value[24] = rec.cnt.sync_found;
        value[25] = rec.cnt.sync_valid;
        value[31] = valid;
      end
      3'd1: begin
        value[15:0]  = rec.columns;
        value[31:16] = rec.cnt.erase_cols;
      end
      3'd2: begin
        value[15:0] = rec.cnt.slips;
        value[19:16] = rec.cnt.final_bin;
        value[20] = rec.cnt.bin_valid;
      end
      3'd3: value = rec.cnt.hist[3:0];
      3'd4: value = rec.cnt.hist[7:4];
      3'd5: value = rec.cnt.hist[11:8];
      3'd6: value = rec.cnt.hist[15:12];
      default: value = '0;
    endcase
    return value;
  endfunction

endpackage
