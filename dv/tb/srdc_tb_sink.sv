// Sector-decoder sink: random backpressure, stream protocol checks, beat dump
module srdc_tb_sink
  import srdc_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        tvalid_i,
    output logic        tready_o,
    input  logic [63:0] tdata_i,
    input  logic [ 7:0] tkeep_i,
    input  logic        tlast_i,
    input  logic [23:0] tuser_i
);
  int drop_pct = 10;
  bit hold_low;
  int log_fd;
  int errors;
  int beats;
  random_source drops;

  logic held_valid;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic [23:0] held_user;

  initial begin
    tready_o = 0;
    log_fd = 0;
    drops = new(1);
  end

  function automatic void seed(longint unsigned value);
    drops = new(value);
  endfunction

  always @(negedge clk_i) tready_o <= !hold_low && drops.below(100) >= drop_pct;

  // Protocol
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (tvalid_i) begin
        $error("TVALID high during reset");
        errors++;
      end
      held_valid <= 0;
    end else begin
      if (held_valid) begin
        if (!tvalid_i) begin
          $error("TVALID dropped before the beat was taken");
          errors++;
        end else if (tdata_i !== held_data || tkeep_i !== held_keep || tlast_i !== held_last ||
                     tuser_i !== held_user) begin
          $error("beat changed while TVALID high and TREADY low");
          errors++;
        end
      end
      if (tvalid_i && $isunknown({tdata_i, tkeep_i, tlast_i, tuser_i})) begin
        $error("unknown bits on a valid beat");
        errors++;
      end
      held_valid <= tvalid_i && !tready_o;
      held_data  <= tdata_i;
      held_keep  <= tkeep_i;
      held_last  <= tlast_i;
      held_user  <= tuser_i;
      if (tvalid_i && tready_o) begin
        beats++;
        if (log_fd != 0)
          $fwrite(log_fd, "%016x %02x %0d %06x\n", tdata_i, tkeep_i, tlast_i, tuser_i);
      end
    end
  end

endmodule
