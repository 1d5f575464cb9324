// Packet checks that need no reference model
module srdc_tb_checker
  import srdc_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input int          play_clock_i,
    input logic        tvalid_i,
    input logic        tready_i,
    input logic [63:0] tdata_i,
    input logic [ 7:0] tkeep_i,
    input logic        tlast_i,
    input logic [23:0] tuser_i
);
  sector_log accepted;
  bit check_bits;
  bit check_latency = 1;
  int latency_limit = 1800;
  // Bit error limits per mode (conventional, SRTR, dual) on columns that are not erased. They sit
  // well above the rates the bank tables give on interpolated samples and well below a misaligned
  // or wrongly banked sector, which is near one half.
  int bit_error_limit_ppm[3] = '{50000, 100000, 20000};

  int errors;
  int packets;
  int beat_in_packet;
  int columns;
  int bit_errors;
  int bits_checked;
  int total_bit_errors;
  int total_bits_checked;
  int worst_latency;
  int worst_latency_tag;
  int last_progress;
  int status_seen[int];
  int erased_columns[int];
  int erased;

  function automatic void restart();
    packets = 0;
    beat_in_packet = 0;
    columns = 0;
    bit_errors = 0;
    bits_checked = 0;
    erased = 0;
  endfunction

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic void check_beat();
    sector_plan sector;
    int tag = int'(tuser_i[15:0]);
    int status = int'(tuser_i[23:16]);
    int kept = 0;
    bit gap = 0;
    bit conv;

    if (packets >= accepted.items.size()) begin
      fail($sformatf("beat of tag %0d with no descriptor outstanding", tag));
      return;
    end
    sector = accepted.items[packets];
    conv   = sector.mode == ModeConv;
    if (beat_in_packet == 0 && tag != sector.tag)
      fail($sformatf("packet %0d has tag %0d, descriptor order gives %0d", packets, tag, sector.tag
           ));
    if (!tlast_i && status != 0)
      fail($sformatf("tag %0d: status 0x%02x before TLAST", tag, status));

    // Byte lanes
    for (int i = 0; i < 4; i++) begin
      bit keep0 = tkeep_i[2*i];
      bit keep1 = tkeep_i[2*i+1];
      if (keep0) begin
        if (gap) fail($sformatf("tag %0d: TKEEP 0x%02x is not a prefix of columns", tag, tkeep_i));
        kept++;
      end else gap = 1;
      if (keep1 != (keep0 && !conv))
        fail($sformatf(
             "tag %0d mode %0d: TKEEP 0x%02x does not match the mode", tag, sector.mode, tkeep_i));
      if (conv && tdata_i[16*i+8+:8] != 0)
        fail($sformatf("tag %0d: track 1 byte set in conventional mode", tag));
      for (int t = 0; t < 2; t++) begin
        logic [7:0] data = tdata_i[16*i+8*t+:8];
        int llr = int'($signed(data[5:0]));
        if (!tkeep_i[2*i+t]) continue;
        if (t == 0 && data[6]) erased++;
        if (llr == -32) fail($sformatf("tag %0d: LLR -32 out of range", tag));
        if (data[6] && llr != 0) fail($sformatf("tag %0d: erased byte with LLR %0d", tag, llr));
        if ((data[7] && llr < 0) || (!data[7] && llr > 0))
          fail($sformatf("tag %0d: LLR %0d disagrees with hard decision %0d", tag, llr, data[7]));
        if (check_bits && !data[6] && columns + i < sector.bits.size()) begin
          bits_checked++;
          if (data[7] != sector.bits[columns+i][t]) bit_errors++;
        end
      end
    end
    if (!tlast_i && kept != 4)
      fail($sformatf("tag %0d: beat of %0d columns before TLAST", tag, kept));

    // Latency from the column's last sample
    if (kept > 0 && columns + kept - 1 < sector.col_clock.size()) begin
      int latency = play_clock_i - sector.col_clock[columns+kept-1];
      if (latency > worst_latency) begin
        worst_latency = latency;
        worst_latency_tag = tag;
      end
    end
    columns += kept;
    beat_in_packet++;

    if (tlast_i) begin
      status_seen[status] = status_seen.exists(status) ? status_seen[status] + 1 : 1;
      if (status == 0 && columns != sector.length)
        fail(
            $sformatf(
            "tag %0d: %0d columns for a length of %0d and clean status", tag, columns, sector.length
            ));
      if (columns > sector.length)
        fail($sformatf("tag %0d: %0d columns for a length of %0d", tag, columns, sector.length));
      if (columns == 0 && beat_in_packet != 1)
        fail($sformatf("tag %0d: empty packet of %0d beats", tag, beat_in_packet));
      if (check_bits && status == 0 && bits_checked > 0 &&
          longint'(bit_errors) * 1000000 > longint'(bits_checked) * bit_error_limit_ppm[sector.mode%3])
        fail($sformatf("tag %0d: %0d bit errors in %0d bits", tag, bit_errors, bits_checked));
      $display(
          "packet %0d tag %0d mode %0d: %0d of %0d columns, status 0x%02x, %0d erased, %0d bit errors",
          packets, tag, sector.mode, columns, sector.length, status, erased, bit_errors);
      erased_columns[tag] = erased;
      total_bit_errors += bit_errors;
      total_bits_checked += bits_checked;
      packets++;
      beat_in_packet = 0;
      columns = 0;
      bit_errors = 0;
      bits_checked = 0;
      erased = 0;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && tvalid_i && tready_i) begin
      last_progress = play_clock_i;
      check_beat();
    end
  end

  function automatic void report();
    $display(
        "checker: %0d packets, %0d errors, worst latency %0d clocks (tag %0d), %0d bit errors in %0d bits",
        packets, errors, worst_latency, worst_latency_tag, total_bit_errors, total_bits_checked);
    if (check_latency && worst_latency > latency_limit)
      fail($sformatf("worst latency %0d clocks is over the %0d limit", worst_latency, latency_limit
           ));
  endfunction

endmodule
