// Bank-entry loader and the two equalizer coefficient sets
//
// A load copies the coefficient and target words of one bank entry into the
// set named at its start, one word per granted request. The other set stays
// untouched, so the segment that streams from it never sees a change.
module srdc_eq_bank
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         load_start_i,
    input  logic                         load_set_i,
    input  logic                         load_copy_i,
    input  logic         [    BankW-1:0] load_bank_i,
    output logic                         load_busy_o,
    output logic                         load_done_o,
    output logic                         load_write_o,
    output logic                         load_write_set_o,
    output logic                         bank_req_o,
    output logic                         bank_copy_o,
    output logic         [BankAddrW-1:0] bank_addr_o,
    input  logic                         bank_gnt_i,
    // Reserved bits of the entry words are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [         31:0] bank_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output coef_set_t    [          1:0] coef_o,
    output target_pair_t [          1:0] target_o
);
  `include "srdc_assert.svh"

  logic busy_q;
  logic set_q;
  logic copy_q;
  logic [BankW-1:0] bank_q;
  logic [WordW-1:0] req_word_q;
  logic req_left_q;
  logic rsp_valid_q;
  logic [WordW-1:0] rsp_word_q;

  coef_set_t [1:0] coef_q;
  target_pair_t [1:0] target_q;

  logic req_taken;
  logic last_word;

  assign bank_req_o  = busy_q && req_left_q;
  assign bank_copy_o = copy_q;
  assign bank_addr_o = {bank_q, req_word_q};
  assign req_taken   = bank_req_o && bank_gnt_i;
  assign last_word   = (req_word_q == WordW'(LoadWords - 1));

  // Requests and responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      set_q       <= 1'b0;
      copy_q      <= 1'b0;
      bank_q      <= '0;
      req_word_q  <= '0;
      req_left_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_word_q  <= '0;
    end else if (flush_i) begin
      busy_q      <= 1'b0;
      req_left_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      if (load_start_i) begin
        busy_q     <= 1'b1;
        set_q      <= load_set_i;
        copy_q     <= load_copy_i;
        bank_q     <= load_bank_i;
        req_word_q <= '0;
        req_left_q <= 1'b1;
      end else if (req_taken) begin
        req_word_q <= req_word_q + 1'b1;
        if (last_word) begin
          req_left_q <= 1'b0;
        end
      end

      rsp_valid_q <= req_taken;
      if (req_taken) begin
        rsp_word_q <= req_word_q;
      end

      if (load_done_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign load_busy_o = busy_q;
  assign load_done_o = rsp_valid_q && (rsp_word_q == WordW'(LoadWords - 1));
  assign load_write_o = rsp_valid_q;
  assign load_write_set_o = set_q;

  // Word unpacking
  always_ff @(posedge clk_i) begin
    if (rsp_valid_q) begin
      if (32'(rsp_word_q) < CoefWords) begin
        coef_q[set_q][2*rsp_word_q]   <= bank_rdata_i[CoefW-1:0];
        coef_q[set_q][2*rsp_word_q+1] <= bank_rdata_i[16+:CoefW];
      end else begin
        for (int t = 0; t < NumTracks; t++) begin
          if (32'(rsp_word_q) == CoefWords + 2 * t) begin
            target_q[set_q][t].h0 <= bank_rdata_i[0+:TapW];
            target_q[set_q][t].h1 <= bank_rdata_i[8+:TapW];
            target_q[set_q][t].h2 <= bank_rdata_i[16+:TapW];
          end
          if (32'(rsp_word_q) == CoefWords + 2 * t + 1) begin
            target_q[set_q][t].g1 <= bank_rdata_i[0+:TapW];
            target_q[set_q][t].g2 <= bank_rdata_i[8+:TapW];
            target_q[set_q][t].p1 <= bank_rdata_i[16+:NpW];
            target_q[set_q][t].p2 <= bank_rdata_i[24+:NpW];
          end
        end
      end
    end
  end

  assign coef_o   = coef_q;
  assign target_o = target_q;

  `SRDC_ASSERT(StartWhenIdle, load_start_i |-> !busy_q, clk_i, rst_ni)
  `SRDC_ASSERT(ReqHeldUntilGrant, (bank_req_o && !bank_gnt_i && !flush_i) |=> (bank_req_o && $stable
                                  (bank_addr_o) && $stable(bank_copy_o)), clk_i, rst_ni)
  `SRDC_ASSERT(WordInRange, bank_req_o |-> (32'(req_word_q) < LoadWords), clk_i, rst_ni)
  `SRDC_ASSERT(ResponseInLoad, rsp_valid_q |-> busy_q, clk_i, rst_ni)
  `SRDC_ASSERT_KNOWN(ReqKnown, bank_req_o, clk_i, rst_ni)

endmodule
