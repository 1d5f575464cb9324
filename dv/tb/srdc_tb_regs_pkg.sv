// Register map and settings as the testbench uses them
package srdc_tb_regs_pkg;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [31:0] IdValue = 32'h5352_4443;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [31:0] CtrlDpReset = 32'h1;
  localparam logic [31:0] CtrlSwap = 32'h2;
  localparam logic [15:0] RegStatus = 16'h000c;
  localparam logic [31:0] StatusFlushBusy = 32'h4;
  localparam logic [31:0] StatusPairLost = 32'h8;
  localparam int StatusLevelLsb = 8;
  localparam logic [31:0] StatusStatLost = 32'h1_0000;
  localparam logic [15:0] RegIntStatus = 16'h0010;
  localparam logic [31:0] IntLost = 32'h2;
  localparam logic [31:0] IntFlushDone = 32'h10;
  localparam logic [15:0] RegIntEnable = 16'h0014;
  localparam logic [15:0] RegCntOvfCols = 16'h0040;
  localparam logic [15:0] RegCntOverrun = 16'h0044;
  localparam logic [15:0] RegCntStatLost = 16'h0048;
  localparam logic [15:0] RegCntEbLost = 16'h004c;
  localparam logic [15:0] RegStat0 = 16'h0080;
  localparam int StatWords = 7;
  localparam int StatValidBit = 31;
  localparam int StatFifoDepth = 16;
  localparam logic [15:0] RegFeLoop = 16'h0100;
  localparam logic [15:0] RegFeNco = 16'h0108;
  localparam logic [15:0] RegFeAcq = 16'h0110;
  localparam logic [15:0] RegFeSync = 16'h0114;
  localparam logic [15:0] RegFeSyncWin = 16'h0118;
  localparam logic [15:0] RegDet = 16'h0140;
  localparam logic [15:0] BankBase = 16'h1000;
  localparam int BankEntryStride = 'h80;
  localparam logic [15:0] ThrBase = 16'h3000;

  // Gain loop held at exactly 1, because the bank tables are designed at the raw ADC scale. The
  // baseline loop is off too: the plant has no offset outside asperities, and the loop's fixed
  // slicer level turns the spread of data levels into about 7 LSB rms of baseline wander.
  localparam logic [31:0] FeLoopValue = 32'h0000_4000;
  localparam logic [15:0] SyncPattern = 16'ha3c5;
  localparam int AcqLen = 96;
  localparam int LlrShift = 4;

  localparam int DefaultPreambleLen = 256;
  localparam int MinPreambleLen = 128;
  localparam int LateDescClocks = 30;
  localparam int MaxInFlight = 32;
  localparam int NumBankEntries = 16;

  // A back-to-back sector starts 81 to 84 samples into its preamble. The gate rises one clock
  // before the sector starts, so it is placed 4 samples earlier to give the first sector the same lag.
  localparam real StartLagSamples = 82.0;
  localparam real GateLeadSamples = 4.0;
  // The window opens 130 samples before the last mark bit, which leaves room for the drift of a
  // long sector should a missed sector's count not follow the media.
  localparam int SyncWindowEarly = 130;
  localparam int SyncWindowLate = 24;

endpackage
