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
  // Bit error limits per mode (conventional, SRTR, dual) on columns that are not erased, from the
  // float model's whole chain on the same plant at 30 dB: the mean plus five standard deviations
  // of its 1024-column blocks, so a sector of 1,024 columns or more in lock stays below them. A
  // misaligned or wrongly banked sector is near one half.
  int bit_error_limit_ppm[3] = '{45600, 40400, 5800};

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

  // Datapath reset bookkeeping. A sector paired before the reset may give no packet, and then it
  // must give a FLUSHED record instead. Records are read over APB some time after the packets that
  // follow, so a packet may skip sectors that are confirmed only later.
  int skip_limit;
  bit skipped[int];
  bit flushed[int];
  int packet_status[int];
  int packet_columns[int];
  int records;
  int last_record_index = -1;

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

  function automatic int descriptor_index(int tag);
    foreach (accepted.items[i]) if (accepted.items[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic void skip_flushed();
    while (beat_in_packet == 0 && packets < accepted.items.size() &&
           flushed.exists(accepted.items[packets].tag)) packets++;
  endfunction

  // A packet whose tag is further down the descriptor order passes over sectors of the reset
  function automatic bit skip_to(int tag);
    int index = descriptor_index(tag);
    if (index <= packets || index > skip_limit) return 0;
    for (int i = packets; i < index; i++) skipped[accepted.items[i].tag] = 1;
    packets = index;
    return 1;
  endfunction

  // Status on the closing beat of a tag's packet, zero without a packet
  function automatic int closing_status(int tag);
    return packet_status.exists(tag) ? packet_status[tag] : 0;
  endfunction

  // One status record as read from the status FIFO
  function automatic void note_record(int tag, int status, int record_columns);
    int index = descriptor_index(tag);
    records++;
    if (index < 0) begin
      fail($sformatf("record of tag %0d, which no descriptor carried", tag));
      return;
    end
    if (index <= last_record_index)
      fail($sformatf("record of tag %0d out of descriptor order", tag));
    last_record_index = index;
    if ((status & SectorFlushed) != 0) begin
      if (packet_status.exists(tag) || (index == packets && beat_in_packet > 0))
        fail($sformatf("tag %0d has a packet and a FLUSHED record", tag));
      if (flushed.exists(tag)) fail($sformatf("tag %0d has two FLUSHED records", tag));
      if (index >= skip_limit) fail($sformatf("tag %0d paired after the reset is FLUSHED", tag));
      if (record_columns != 0)
        fail($sformatf("FLUSHED record of tag %0d counts %0d columns", tag, record_columns));
      flushed[tag] = 1;
      skip_flushed();
    end else if (!packet_status.exists(tag)) begin
      fail($sformatf("record of tag %0d, status 0x%02x, before its packet", tag, status));
    end else if (packet_status[tag] != status || packet_columns[tag] != record_columns) begin
      fail($sformatf(
           "record of tag %0d: status 0x%02x and %0d columns, packet 0x%02x and %0d",
           tag,
           status,
           record_columns,
           packet_status[tag],
           packet_columns[tag]
           ));
    end
  endfunction

  function automatic void check_beat();
    sector_plan sector;
    int tag = int'(tuser_i[15:0]);
    int status = int'(tuser_i[23:16]);
    int kept = 0;
    bit gap = 0;
    bit conv;

    skip_flushed();
    if (packets >= accepted.items.size()) begin
      fail($sformatf("beat of tag %0d with no descriptor outstanding", tag));
      return;
    end
    if (beat_in_packet == 0 && tag != accepted.items[packets].tag && !skip_to(tag))
      fail($sformatf(
           "packet %0d has tag %0d, descriptor order gives %0d",
           packets,
           tag,
           accepted.items[packets].tag
           ));
    sector = accepted.items[packets];
    conv   = sector.mode == ModeConv;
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
      packet_status[tag]  = status;
      packet_columns[tag] = columns;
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
    foreach (skipped[tag])
    if (!flushed.exists(tag)) fail($sformatf("tag %0d has no packet and no FLUSHED record", tag));
    if (check_latency && worst_latency > latency_limit)
      fail($sformatf("worst latency %0d clocks is over the %0d limit", worst_latency, latency_limit
           ));
  endfunction

endmodule
