// Head-offset bin decision
//
// Every finished window streams seventeen threshold words through one
// pipelined multiplier: the current bin's lower and upper thresholds widened by
// the hysteresis, then LOWER_1 to LOWER_15 for the count. SRTR sectors read
// their own set, where the upper threshold of a bin is the next lower one. We
// always run the whole stream, so the decision comes a fixed time after the
// window, and a window that makes no decision runs it without reads. The bin in
// force goes back to the column side, to the sector's report and to the
// equalizer.
module srdc_offset_dec
  import srdc_pkg::*;
  import srdc_est_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      close_valid_i,
    input  est_close_t                close_i,
    // The sector fields and threshold bits that the decision needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  est_set_t                  set_i,
    input  logic       [   BankW-1:0] bin_i,
    input  logic                      port_free_i,
    output logic                      req_o,
    output logic                      copy_o,
    output logic       [ThrWordW-1:0] addr_o,
    input  logic       [        31:0] rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      res_valid_o,
    output logic                      res_par_o,
    output logic       [   BankW-1:0] res_bin_o,
    output logic                      report_o,
    output logic       [   SlotW-1:0] report_slot_o,
    output logic       [   BankW-1:0] report_bin_o,
    output logic                      bank_valid_o,
    output seg_bank_t                 bank_o,
    input  logic                      bank_pop_i,
    output logic                      busy_o,
    output logic                      busy_par_o
);
  `include "srdc_assert.svh"

  localparam int unsigned BankFifoDepth = 4;
  localparam logic [ReadIdxW-1:0] LastRead = ReadIdxW'(NumReads - 1);

  // Window being decided
  logic busy_q;
  logic [ReadIdxW-1:0] idx_q;
  logic par_q;
  logic decide_q;
  logic push_q;
  logic [SegIdxW-1:0] seg_q;
  logic [MagW-1:0] bn_q;
  logic [MagW-1:0] bf_q;
  logic [BankW-1:0] cur_q;
  logic [ThrW-1:0] hyst_q;
  logic copy_q;
  logic srtr_q;
  logic has_slot_q;
  logic [SlotW-1:0] slot_q;
  logic [srdc_eq_pkg::SeqW-1:0] seq_q;

  logic positive;
  logic issue;

  assign positive = !close_i.bn[BoxSumW-1] && (close_i.bn != '0) && !close_i.bf[BoxSumW-1]
      && (close_i.bf != '0);
  assign issue = busy_q && (!decide_q || port_free_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      idx_q  <= '0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
    end else if (close_valid_i) begin
      busy_q <= 1'b1;
      idx_q  <= '0;
    end else if (issue) begin
      busy_q <= (idx_q != LastRead);
      idx_q  <= idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_i) begin
      par_q      <= close_i.par;
      decide_q   <= close_i.decide && positive;
      push_q     <= close_i.push;
      seg_q      <= close_i.seg;
      bn_q       <= close_i.bn[MagW-1:0];
      bf_q       <= close_i.bf[MagW-1:0];
      cur_q      <= bin_i;
      hyst_q     <= set_i.hyst;
      copy_q     <= set_i.table_copy;
      srtr_q     <= set_i.srtr;
      has_slot_q <= set_i.has_slot;
      slot_q     <= set_i.slot;
      seq_q      <= set_i.seq;
    end
  end

  // Reads: LOWER_c, UPPER_c, then LOWER_1 to LOWER_15
  assign req_o  = issue && decide_q;
  assign copy_o = copy_q;

  // In SRTR the upper threshold of bin 15 is never used, so its read goes to LOWER_15
  always_comb begin
    if (srtr_q) begin
      if (idx_q == '0) begin
        addr_o = WordSrtr + ThrWordW'(cur_q);
      end else if (idx_q == ReadIdxW'(1)) begin
        addr_o = WordSrtr + ThrWordW'(cur_q) + ((cur_q == BankW'(NumBanks - 1)) ? '0 : ThrWordW'(1));
      end else begin
        addr_o = WordSrtr + ThrWordW'(idx_q - 1'b1);
      end
    end else if (idx_q == '0) begin
      addr_o = {1'b0, cur_q, 1'b0};
    end else if (idx_q == ReadIdxW'(1)) begin
      addr_o = {1'b0, cur_q, 1'b1};
    end else begin
      addr_o = ThrWordW'({idx_q - 1'b1, 1'b0});
    end
  end

  // Word in, then operand, product and compare stages
  logic rd_valid_q;
  logic [ReadIdxW-1:0] rd_idx_q;
  logic op_valid_q;
  logic [ReadIdxW-1:0] op_idx_q;
  logic [OperandW-1:0] op_q;
  logic mul_valid_q;
  logic [ReadIdxW-1:0] mul_idx_q;
  logic [CmpW-1:0] mul_q;

  logic [ThrW-1:0] word;
  logic [OperandW-1:0] operand;
  logic [OperandW-1:0] lowered;

  assign word = rdata_i[ThrW-1:0];
  assign lowered = OperandW'(word) - OperandW'(hyst_q);

  always_comb begin
    if (rd_idx_q == '0) begin
      operand = lowered[OperandW-1] ? '0 : lowered;
    end else if (rd_idx_q == ReadIdxW'(1)) begin
      operand = OperandW'(word) + OperandW'(hyst_q);
    end else begin
      operand = OperandW'(word);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      op_valid_q  <= 1'b0;
      mul_valid_q <= 1'b0;
    end else if (flush_i) begin
      rd_valid_q  <= 1'b0;
      op_valid_q  <= 1'b0;
      mul_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= issue;
      op_valid_q  <= rd_valid_q;
      mul_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_idx_q  <= idx_q;
    op_idx_q  <= rd_idx_q;
    op_q      <= decide_q ? operand : '0;
    mul_idx_q <= op_idx_q;
    mul_q     <= CmpW'(op_q) * CmpW'(bf_q);
  end

  // R = BN * 4096 against each product
  logic [CmpW-1:0] scaled;
  logic at_least;
  logic low_ok_q;
  logic high_ok_q;
  logic [BankW:0] count_q;
  logic [BankW:0] count;
  logic done;
  logic [BankW-1:0] next_bin;

  assign scaled = CmpW'({bn_q, ThrFrac'(0)});
  assign at_least = scaled >= mul_q;
  assign count = count_q + (BankW + 1)'(at_least);
  assign done = mul_valid_q && (mul_idx_q == LastRead);
  assign next_bin = (low_ok_q && high_ok_q) ? cur_q : count[BankW-1:0];

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      if (mul_idx_q == '0) begin
        low_ok_q <= (cur_q == '0) || at_least;
        count_q  <= '0;
      end else if (mul_idx_q == ReadIdxW'(1)) begin
        high_ok_q <= (cur_q == BankW'(NumBanks - 1)) || !at_least;
      end else begin
        count_q <= count;
      end
    end
  end

  // Outcome
  logic res_valid_q;
  logic res_push_q;
  seg_bank_t res_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_push_q  <= 1'b0;
      report_o    <= 1'b0;
    end else if (flush_i) begin
      res_valid_q <= 1'b0;
      res_push_q  <= 1'b0;
      report_o    <= 1'b0;
    end else begin
      res_valid_q <= done && decide_q;
      res_push_q  <= done && push_q;
      report_o    <= done && decide_q && has_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done) begin
      res_bin_o       <= decide_q ? next_bin : cur_q;
      res_par_o       <= par_q;
      report_slot_o   <= slot_q;
      res_bank_q.seq  <= seq_q;
      res_bank_q.seg  <= seg_q;
      res_bank_q.bank <= decide_q ? next_bin : cur_q;
    end
  end

  assign res_valid_o  = res_valid_q;
  assign report_bin_o = res_bin_o;

  // Banks of the segments to come, in order
  logic bank_full;
  logic bank_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BankFifoDepth+1)-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  srdc_fifo #(
      .T    (seg_bank_t),
      .Depth(BankFifoDepth)
  ) u_bank_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (res_push_q),
      .data_i (res_bank_q),
      .full_o (bank_full),
      .pop_i  (bank_pop_i),
      .data_o (bank_o),
      .empty_o(bank_empty),
      .count_o(bank_count)
  );

  assign bank_valid_o = !bank_empty;
  assign busy_o = busy_q || rd_valid_q || op_valid_q || mul_valid_q || res_valid_q;
  assign busy_par_o = par_q;

  `SRDC_ASSERT(OneWindowAtATime, close_valid_i |-> !busy_o, clk_i, rst_ni)
  `SRDC_ASSERT(BankFifoRoom, res_push_q |-> !bank_full, clk_i, rst_ni)
  `SRDC_ASSERT(PopOnlyHeld, bank_pop_i |-> !bank_empty, clk_i, rst_ni)
  `SRDC_ASSERT(LowerBeforeCount,
               (mul_valid_q && mul_idx_q > ReadIdxW'(1)) |-> !$isunknown(count_q), clk_i, rst_ni)

endmodule
