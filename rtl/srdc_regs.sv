// APB4 register block with the status FIFO and the two swapped tables.
// An access takes effect at the end of its setup phase, so registers answer with no wait
// state. A table access waits in the access phase while the table's datapath reader asks for
// the port, because the reader always wins. Threshold table writes are registered and reach
// the RAM one clock later, which is still before any APB read can follow.
module srdc_regs
  import srdc_pkg::*;
  import srdc_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,

    output fe_cfg_t  cfg_fe_o,
    output det_cfg_t cfg_det_o,
    output logic     bank_active_o,
    output logic     swap_req_o,
    input  logic     swap_take_i,
    input  logic     copy_busy_i,
    output logic     dp_reset_o,
    input  logic     flush_busy_i,
    input  logic     flush_done_i,
    input  logic     pair_lost_i,

    input logic      stat_push_i,
    input stat_rec_t stat_rec_i,

    input logic [OvfColsW-1:0] overflow_cols_i,
    input logic                overrun_i,
    input logic                obuf_overrun_i,
    input logic                eb_lost_i,

    input  logic                 bank_req_i,
    input  logic                 bank_copy_i,
    input  logic [BankAddrW-1:0] bank_addr_i,
    output logic                 bank_gnt_o,
    output logic [ ApbDataW-1:0] bank_rdata_o,

    input  logic                thr_req_i,
    input  logic                thr_copy_i,
    input  logic [ThrAddrW-1:0] thr_addr_i,
    output logic                thr_gnt_o,
    output logic [ApbDataW-1:0] thr_rdata_o
);
  `include "srdc_assert.svh"

  localparam int unsigned BankRamAddrW = BankAddrW + 1;
  localparam int unsigned ThrRamAddrW = ThrAddrW + 1;
  localparam logic [GlobalCntW-1:0] GlobalCntMax = '1;

  // Access decode
  apb_state_e apb_state_d, apb_state_q;
  logic setup, take;
  logic is_bank, is_thr, is_table, is_reg;
  logic reg_hit, reg_ro;
  logic [ApbDataW-1:0] reg_rdata;
  logic strobe_ok, refuse, error;
  logic table_write_ok, table_ok;
  logic port_free, table_go;
  logic pready_d, pready_q;
  logic pslverr_d, pslverr_q;
  logic [ApbDataW-1:0] prdata_d, prdata_q;
  logic table_rd_d, table_rd_q;
  logic bank_rd_d, bank_rd_q;

  // Registers
  fe_cfg_t fe_d, fe_q;
  det_cfg_t det_d, det_q;
  logic active_d, active_q;
  logic pending_d, pending_q;
  logic dp_reset_d, dp_reset_q;
  logic lost_d, lost_q;
  logic [NumIrq-1:0] int_status_d, int_status_q;
  logic [NumIrq-1:0] int_enable_d, int_enable_q;
  logic [NumIrq-1:0] int_set;
  logic irq_q;
  logic copy_busy_q;
  logic [GlobalCntW-1:0] ovf_cols_d, ovf_cols_q;
  logic [GlobalCntW-1:0] overrun_d, overrun_q;
  logic [GlobalCntW-1:0] stat_lost_d, stat_lost_q;
  logic [GlobalCntW-1:0] eb_lost_d, eb_lost_q;
  logic reg_write, reg_read;
  logic [ApbAddrW-1:0] reg_addr;

  // Status FIFO
  logic stat_full, stat_empty, stat_pop, stat_take, stat_drop;
  stat_rec_t stat_head;
  logic [StatLevelW-1:0] stat_level;

  // Table RAMs
  logic bank_ram_req, bank_ram_we;
  logic [BankRamAddrW-1:0] bank_ram_addr;
  logic [ApbDataW-1:0] bank_ram_rdata;
  logic thr_ram_re;
  logic [ThrRamAddrW-1:0] thr_ram_raddr;
  logic [ApbDataW-1:0] thr_ram_rdata;
  logic apb_bank_req, apb_thr_read;
  logic thr_write_d, thr_write_q;
  logic [ThrRamAddrW-1:0] thr_waddr_q;
  logic [ApbDataW-1:0] thr_wdata_q;
  logic thr_hit, thr_forward_q;

  assign setup = psel_i && !penable_i && (apb_state_q == ApbIdle);
  assign reg_addr = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign is_bank = (paddr_i[15:11] == BankTableBase[15:11]);
  assign is_thr = (paddr_i[15:8] == ThrTableBase[15:8]) && (paddr_i[7:2] <= ThrAddrW'(ThrLastWord));
  assign is_table = is_bank || is_thr;
  assign strobe_ok = !pwrite_i || (pstrb_i == 4'hF);

  // Shadow writes are refused while a swap is pending or the old copy is still referenced
  assign table_write_ok = strobe_ok && !pending_q && !copy_busy_i;
  assign refuse = pwrite_i && is_table && (pending_q || copy_busy_i);

  // Register read mux
  always_comb begin
    reg_hit   = 1'b1;
    reg_ro    = 1'b0;
    reg_rdata = '0;
    unique case (reg_addr)
      RegId: begin
        reg_rdata = IdValue;
        reg_ro = 1'b1;
      end
      RegVersion: begin
        reg_rdata = VersionValue;
        reg_ro = 1'b1;
      end
      RegCtrl: begin
        reg_rdata[CtrlDpReset] = flush_busy_i || dp_reset_q;
        reg_rdata[CtrlSwap] = pending_q;
      end
      RegStatus: begin
        reg_rdata[StatusSwapPending] = pending_q;
        reg_rdata[StatusCopyBusy] = copy_busy_i;
        reg_rdata[StatusFlushBusy] = flush_busy_i || dp_reset_q;
        reg_rdata[StatusPairLost] = pair_lost_i;
        reg_rdata[StatusLevelLsb+:StatLevelW] = stat_level;
        reg_rdata[StatusLost] = lost_q;
      end
      RegIntStatus: reg_rdata[NumIrq-1:0] = int_status_q;
      RegIntEnable: reg_rdata[NumIrq-1:0] = int_enable_q;
      RegCntOvfCols: reg_rdata = ovf_cols_q;
      RegCntOverrun: reg_rdata = overrun_q;
      RegCntStatLost: reg_rdata = stat_lost_q;
      RegCntEbLost: reg_rdata = eb_lost_q;
      RegStatWord0, RegStatWord0 + 16'd4, RegStatWord0 + 16'd8, RegStatWord0 + 16'd12,
      RegStatWord0 + 16'd16, RegStatWord0 + 16'd20, RegStatWord0 + 16'd24: begin
        reg_rdata = stat_empty ? '0 : stat_word(stat_head, 1'b1, paddr_i[4:2]);
        reg_ro = 1'b1;
      end
      RegFeLoop: reg_rdata = {8'd0, fe_q.asym, fe_q.gain_init, fe_q.gain_shift, fe_q.bl_shift};
      RegFeTa: reg_rdata = {8'd0, fe_q.guard, 4'd0, fe_q.ta_shift, fe_q.ta_thresh};
      RegFeNco: reg_rdata = {8'd0, fe_q.nco_step};
      RegFeGains:
      reg_rdata = {
        16'd0, fe_q.trk_ki_shift, fe_q.trk_kp_shift, fe_q.acq_ki_shift, fe_q.acq_kp_shift
      };
      RegFeAcq: reg_rdata = {fe_q.preamble_len, fe_q.acq_len};
      RegFeSync: reg_rdata = {fe_q.sync_mask, fe_q.sync_pattern};
      RegFeSyncWin: reg_rdata = {fe_q.sync_win_len, fe_q.sync_win_start};
      RegFeSyncTol: reg_rdata = {16'd0, fe_q.r1_phase, 4'd0, fe_q.sync_tol};
      RegFeSlip: reg_rdata = {16'd0, fe_q.slip_len, fe_q.slip_thresh};
      RegDet: reg_rdata = {23'd0, det_q.lms_en, 5'd0, det_q.llr_shift};
      default: reg_hit = 1'b0;
    endcase
  end

  assign is_reg = reg_hit && !is_table;
  assign error = !(is_reg || is_table) || !strobe_ok || (pwrite_i && is_reg && reg_ro) || refuse;
  assign table_ok = is_table && (!pwrite_i || table_write_ok);

  // The datapath reader owns the table port in any clock it asks for it
  assign port_free = is_bank ? !bank_req_i : !thr_req_i;
  assign take = (setup && !(table_ok && !port_free)) || (apb_state_q == ApbWait && port_free);

  // Table access in this clock. A waiting access passed its checks in its setup phase, and
  // nothing that refuses a shadow write can change while it waits.
  assign table_go = (setup && table_ok) || (apb_state_q == ApbWait);

  // Register writes and reads leave out the table and map checks. The case below only acts on
  // mapped registers, and read-only ones have no write branch.
  assign reg_write = setup && pwrite_i && strobe_ok;
  assign reg_read = setup && !pwrite_i;

  always_comb begin
    apb_state_d = apb_state_q;
    pready_d = 1'b0;
    pslverr_d = pslverr_q;
    prdata_d = prdata_q;
    table_rd_d = table_rd_q;
    bank_rd_d = bank_rd_q;
    unique case (apb_state_q)
      ApbIdle: begin
        if (setup) begin
          if (take) begin
            apb_state_d = ApbDone;
            pready_d = 1'b1;
          end else begin
            apb_state_d = ApbWait;
          end
          pslverr_d  = error;
          prdata_d   = pwrite_i ? '0 : reg_rdata;
          table_rd_d = table_ok && !pwrite_i;
          bank_rd_d  = is_bank;
        end
      end
      ApbWait: begin
        if (take) begin
          apb_state_d = ApbDone;
          pready_d = 1'b1;
        end
      end
      ApbDone: begin
        apb_state_d = ApbIdle;
        table_rd_d  = 1'b0;
      end
      default: apb_state_d = ApbIdle;
    endcase
  end

  assign apb_bank_req = is_bank && !bank_req_i && table_go;
  assign apb_thr_read = is_thr && !thr_req_i && table_go && !pwrite_i;
  assign thr_write_d  = is_thr && !thr_req_i && table_go && pwrite_i;

  // Register writes
  always_comb begin
    fe_d = fe_q;
    det_d = det_q;
    int_enable_d = int_enable_q;
    pending_d = pending_q;
    dp_reset_d = 1'b0;
    lost_d = lost_q;
    active_d = active_q;

    if (reg_write) begin
      unique case (reg_addr)
        RegCtrl: begin
          if (pwdata_i[CtrlDpReset] && !flush_busy_i && !dp_reset_q) begin
            dp_reset_d = 1'b1;
          end
          if (pwdata_i[CtrlSwap]) begin
            pending_d = 1'b1;
          end
        end
        RegStatus: begin
          if (pwdata_i[StatusLost]) begin
            lost_d = 1'b0;
          end
        end
        RegIntEnable: int_enable_d = pwdata_i[NumIrq-1:0];
        RegFeLoop: begin
          fe_d.bl_shift = pwdata_i[3:0];
          fe_d.gain_shift = pwdata_i[7:4];
          fe_d.gain_init = pwdata_i[15:8];
          fe_d.asym = pwdata_i[23:16];
        end
        RegFeTa: begin
          fe_d.ta_thresh = pwdata_i[7:0];
          fe_d.ta_shift = pwdata_i[11:8];
          fe_d.guard = pwdata_i[23:16];
        end
        RegFeNco: fe_d.nco_step = pwdata_i[23:0];
        RegFeGains: begin
          fe_d.acq_kp_shift = pwdata_i[3:0];
          fe_d.acq_ki_shift = pwdata_i[7:4];
          fe_d.trk_kp_shift = pwdata_i[11:8];
          fe_d.trk_ki_shift = pwdata_i[15:12];
        end
        RegFeAcq: begin
          fe_d.acq_len = pwdata_i[15:0];
          fe_d.preamble_len = pwdata_i[31:16];
        end
        RegFeSync: begin
          fe_d.sync_pattern = pwdata_i[15:0];
          fe_d.sync_mask = pwdata_i[31:16];
        end
        RegFeSyncWin: begin
          fe_d.sync_win_start = pwdata_i[15:0];
          fe_d.sync_win_len   = pwdata_i[31:16];
        end
        RegFeSyncTol: begin
          fe_d.sync_tol = pwdata_i[3:0];
          fe_d.r1_phase = pwdata_i[15:8];
        end
        RegFeSlip: begin
          fe_d.slip_thresh = pwdata_i[7:0];
          fe_d.slip_len = pwdata_i[15:8];
        end
        RegDet: begin
          det_d.llr_shift = pwdata_i[LlrShiftW-1:0];
          det_d.lms_en = pwdata_i[8];
        end
        default: ;
      endcase
    end

    // A request written while one is pending merges with it, even in the clock it is taken
    if (swap_take_i) begin
      active_d  = !active_q;
      pending_d = 1'b0;
    end

    if (stat_drop) begin
      lost_d = 1'b1;
    end
  end

  // Interrupts
  always_comb begin
    int_set = '0;
    int_set[IrqRecord] = stat_take;
    int_set[IrqLost] = stat_drop;
    int_set[IrqSwapDone] = swap_take_i;
    int_set[IrqShadowFree] = copy_busy_q && !copy_busy_i;
    int_set[IrqFlushDone] = flush_done_i;

    int_status_d = int_status_q;
    if (reg_write && reg_addr == RegIntStatus) begin
      int_status_d = int_status_q & ~pwdata_i[NumIrq-1:0];
    end
    int_status_d = int_status_d | int_set;
  end

  // Global counters, cleared by a write, saturating. The clear selects last, so the address
  // decode stays out of the adder.
  function automatic logic [GlobalCntW-1:0] count_up(logic [GlobalCntW-1:0] value,
                                                     logic [GlobalCntW-1:0] step, logic clear);
    logic [GlobalCntW-1:0] sum;
    sum = (value > GlobalCntMax - step) ? GlobalCntMax : value + step;
    return clear ? step : sum;
  endfunction

  always_comb begin
    ovf_cols_d =
        count_up(ovf_cols_q, GlobalCntW'(overflow_cols_i), reg_write && reg_addr == RegCntOvfCols);
    overrun_d = count_up(overrun_q, GlobalCntW'(overrun_i || obuf_overrun_i),
                         reg_write && reg_addr == RegCntOverrun);
    stat_lost_d =
        count_up(stat_lost_q, GlobalCntW'(stat_drop), reg_write && reg_addr == RegCntStatLost);
    eb_lost_d = count_up(eb_lost_q, GlobalCntW'(eb_lost_i), reg_write && reg_addr == RegCntEbLost);
  end

  // Status FIFO
  assign stat_drop = stat_push_i && stat_full;
  assign stat_take = stat_push_i && !stat_full;
  assign stat_pop = reg_read && !stat_empty
                  && (reg_addr == RegStatWord0 + 16'd4 * 16'(StatWords - 1));

  srdc_fifo #(
      .T(stat_rec_t),
      .Depth(StatDepth)
  ) u_stat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (stat_take),
      .data_i (stat_rec_i),
      .full_o (stat_full),
      .pop_i  (stat_pop),
      .data_o (stat_head),
      .empty_o(stat_empty),
      .count_o(stat_level)
  );

  // Bank table, both copies in one RAM
  assign bank_gnt_o = bank_req_i;
  assign bank_ram_req = bank_req_i || apb_bank_req;
  assign bank_ram_we = !bank_req_i && pwrite_i;
  assign bank_ram_addr = bank_req_i ? {bank_copy_i, bank_addr_i}
                                    : {!active_q, paddr_i[2+:BankAddrW]};
  assign bank_rdata_o = bank_ram_rdata;

  srdc_ram_1p #(
      .Depth(2 * BankCopyWords),
      .Width(ApbDataW)
  ) u_bank_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(bank_ram_req),
      .we_i(bank_ram_we),
      .addr_i(bank_ram_addr),
      .wdata_i(pwdata_i),
      .rdata_o(bank_ram_rdata)
  );

  // Offset threshold table
  assign thr_gnt_o = thr_req_i;
  assign thr_ram_raddr = thr_req_i ? {thr_copy_i, thr_addr_i} : {!active_q, paddr_i[2+:ThrAddrW]};

  // A reader read of the word being written takes the write data instead, as the write took
  // effect at the APB edge before. The RAM read is skipped, since it would be undefined.
  assign thr_hit = thr_write_q && ({thr_copy_i, thr_addr_i} == thr_waddr_q);
  assign thr_ram_re = (thr_req_i && !thr_hit) || apb_thr_read;
  assign thr_rdata_o = thr_forward_q ? thr_wdata_q : thr_ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_write_q   <= 1'b0;
      thr_waddr_q   <= '0;
      thr_wdata_q   <= '0;
      thr_forward_q <= 1'b0;
    end else begin
      thr_write_q   <= thr_write_d;
      thr_forward_q <= thr_req_i && thr_hit;
      if (thr_write_d) begin
        thr_waddr_q <= {!active_q, paddr_i[2+:ThrAddrW]};
        thr_wdata_q <= pwdata_i;
      end
    end
  end

  srdc_ram_1r1w #(
      .Depth(2 * ThrCopyWords),
      .Width(ApbDataW)
  ) u_thr_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (thr_write_q),
      .waddr_i(thr_waddr_q),
      .wdata_i(thr_wdata_q),
      .re_i   (thr_ram_re),
      .raddr_i(thr_ram_raddr),
      .rdata_o(thr_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= ApbIdle;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      table_rd_q <= 1'b0;
      bank_rd_q <= 1'b0;
      fe_q <= FeCfgReset;
      det_q <= DetCfgReset;
      active_q <= 1'b0;
      pending_q <= 1'b0;
      dp_reset_q <= 1'b0;
      lost_q <= 1'b0;
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q <= 1'b0;
      copy_busy_q <= 1'b0;
      ovf_cols_q <= '0;
      overrun_q <= '0;
      stat_lost_q <= '0;
      eb_lost_q <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
      table_rd_q <= table_rd_d;
      bank_rd_q <= bank_rd_d;
      fe_q <= fe_d;
      det_q <= det_d;
      active_q <= active_d;
      pending_q <= pending_d;
      dp_reset_q <= dp_reset_d;
      lost_q <= lost_d;
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q <= |(int_status_d & int_enable_d);
      copy_busy_q <= copy_busy_i;
      ovf_cols_q <= ovf_cols_d;
      overrun_q <= overrun_d;
      stat_lost_q <= stat_lost_d;
      eb_lost_q <= eb_lost_d;
    end
  end

  // Table reads return the RAM output directly in the completing clock
  always_comb begin
    prdata_o = prdata_q;
    if (table_rd_q) begin
      prdata_o = bank_rd_q ? bank_ram_rdata : thr_ram_rdata;
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign irq_o = irq_q;
  assign cfg_fe_o = fe_q;
  assign cfg_det_o = det_q;
  assign bank_active_o = active_q;
  assign swap_req_o = pending_q;
  assign dp_reset_o = dp_reset_q;

  // APB protocol as seen by the slave
  `SRDC_ASSERT(AccessFollowsSetup, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `SRDC_ASSERT(AddrStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i), clk_i,
               rst_ni)
  `SRDC_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i, clk_i, rst_ni)

  // Tables and status FIFO
  `SRDC_ASSERT(NoTableWriteWhenRefused,
               (bank_ram_we && bank_ram_req) || thr_write_d |-> !pending_q && !copy_busy_i, clk_i,
               rst_ni)
  `SRDC_ASSERT(WaitKeepsChecks, apb_state_q == ApbWait |-> table_ok && !pslverr_q, clk_i, rst_ni)
  `SRDC_ASSERT(ThrWriteToShadow, thr_write_q |-> thr_waddr_q[ThrAddrW] != active_q, clk_i, rst_ni)
  `SRDC_ASSERT(ThrWriteBeforeNextAccess, thr_write_q |-> apb_state_q == ApbDone, clk_i, rst_ni)
  `SRDC_ASSERT(DropOnlyWhenFull, stat_drop |-> stat_full, clk_i, rst_ni)
  `SRDC_ASSERT(SwapOnlyWhenPending, swap_take_i |-> pending_q, clk_i, rst_ni)

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

endmodule
