// Head-offset estimator testbench, driven by beats and checked against decisions from the model
module srdc_offset_tb;
  import srdc_pkg::*;
  import srdc_est_pkg::*;

  localparam int unsigned MaxSectors = 256;
  localparam int unsigned MaxBeats = 4096;
  localparam int unsigned CopyWords = 64;
  localparam int unsigned WordLatency = 31;
  localparam int unsigned EndLatency = WordLatency + 1;
  localparam int unsigned EntryLatency = WordLatency + 1;
  localparam int unsigned Timeout = 2000000;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // Ports
  logic fe_valid_i = 1'b0;
  fe_beat_t fe_beat_i;
  ctx_t [NumSlots-1:0] ctx_i;
  logic thr_req_o;
  logic thr_copy_o;
  logic [ThrWordW-1:0] thr_addr_o;
  logic [31:0] thr_rdata_i;
  logic bin_o;
  logic [SlotW-1:0] bin_slot_o;
  logic [BankW-1:0] bin_value_o;
  logic bank_valid_o;
  seg_bank_t bank_o;
  logic bank_pop_i;

  srdc_offset_est dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .fe_valid_i  (fe_valid_i),
      .fe_beat_i   (fe_beat_i),
      .drop_i      (1'b0),
      .ctx_i       (ctx_i),
      .thr_req_o   (thr_req_o),
      .thr_copy_o  (thr_copy_o),
      .thr_addr_o  (thr_addr_o),
      .thr_gnt_i   (thr_req_o),
      .thr_rdata_i (thr_rdata_i),
      .bin_o       (bin_o),
      .bin_slot_o  (bin_slot_o),
      .bin_value_o (bin_value_o),
      .bank_valid_o(bank_valid_o),
      .bank_o      (bank_o),
      .bank_pop_i  (bank_pop_i)
  );

  // Threshold table, word on the data output in the clock after the request
  logic [31:0] thr_ram[2*CopyWords];

  always_ff @(posedge clk_i) begin
    if (thr_req_o) thr_rdata_i <= thr_ram[{thr_copy_o, thr_addr_o}];
  end

  // Bank entries are taken as soon as they appear
  assign bank_pop_i = bank_valid_o;

  string dir;
  int drive_sector;
  int drive_first;
  int errors = 0;
  longint cycle = 0;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // Clock of every data beat by sector and beat, and of each sector's last beat
  longint beat_clock[MaxSectors][MaxBeats];
  longint last_clock[MaxSectors];
  bit last_empty[MaxSectors];

  // Expected reports and bank entries
  typedef struct {
    int slot;
    int value;
    int sector;
    int column;
    bit at_end;
  } report_t;
  typedef struct {
    int seq;
    int seg;
    int bank;
    int sector;
  } entry_t;
  report_t want_reports[$];
  entry_t want_entries[$];
  int reports_seen = 0;
  int entries_seen = 0;
  int latencies[int];

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endtask

  task automatic read_expected();
    int fd = $fopen({dir, "/expected.txt"}, "r");
    string kind;
    if (fd == 0) $fatal(1, "missing %s/expected.txt", dir);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      int a, b, c, d, e;
      if (kind == "R") begin
        void'($fscanf(fd, "%d %d %d %d %d", a, b, c, d, e));
        want_reports.push_back('{slot: a, value: b, sector: c, column: d, at_end: 1'(e)});
      end else begin
        void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
        want_entries.push_back('{seq: a, seg: b, bank: c, sector: d});
      end
    end
    $fclose(fd);
  endtask

  task automatic read_table();
    int fd = $fopen({dir, "/thr.txt"}, "r");
    int copy, index;
    logic [31:0] word;
    if (fd == 0) $fatal(1, "missing %s/thr.txt", dir);
    while ($fscanf(fd, "%d %d %h", copy, index, word) == 3) thr_ram[copy*CopyWords+index] = word;
    $fclose(fd);
  endtask

  // Beats as the front end sends them, at most one a clock
  task automatic drive();
    int fd = $fopen({dir, "/beats.txt"}, "r");
    string line;
    if (fd == 0) $fatal(1, "missing %s/beats.txt", dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      int v[17];
      fe_beat_t beat;
      if (line.len() < 2) continue;
      if (line[0] == "S") begin
        void'($sscanf(line, "S %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4]));
        ctx_i[v[0]] = '0;
        ctx_i[v[0]].desc.mode = mode_e'(v[1]);
        ctx_i[v[0]].desc.bank_auto = 1'(v[2]);
        ctx_i[v[0]].desc.bank_init = BankW'(v[3]);
        ctx_i[v[0]].table_copy = 1'(v[4]);
      end else if (line[0] == "I") begin
        void'($sscanf(line, "I %d", v[0]));
        repeat (v[0]) @(negedge clk_i);
      end else begin
        if ($sscanf(
                line,
                "B %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                v[0],
                v[1],
                v[2],
                v[3],
                v[4],
                v[5],
                v[6],
                v[7],
                v[8],
                v[9],
                v[10],
                v[11],
                v[12],
                v[13],
                v[14],
                v[15],
                v[16]
            ) != 17)
          $fatal(1, "unparsed beat line %s", line);
        beat = '0;
        for (int i = 0; i < ColsPerBeat; i++) begin
          beat.col[i].lane0 = SampleW'(v[5+3*i]);
          beat.col[i].lane1 = SampleW'(v[6+3*i]);
          beat.col[i].erase = 1'(v[7+3*i]);
        end
        beat.hist = v[2][0];
        beat.eos = v[2][1];
        beat.empty = v[2][2];
        beat.sos = v[2][3];
        beat.ncol = NcolW'(v[3]);
        beat.has_slot = 1'b1;
        beat.slot = SlotW'(v[4]);
        fe_beat_i = beat;
        fe_valid_i = 1'b1;
        drive_sector = v[0];
        drive_first = v[1];
        @(negedge clk_i);
        fe_valid_i = 1'b0;
        fe_beat_i  = '0;
      end
    end
    $fclose(fd);
  endtask

  // Reports, with the clocks from the beat that carries the deciding column
  always @(posedge clk_i) begin
    if (fe_valid_i && !fe_beat_i.hist && !fe_beat_i.empty) begin
      if (drive_first < 4 * MaxBeats) beat_clock[drive_sector][drive_first/4] = cycle;
      if (fe_beat_i.eos) begin
        last_clock[drive_sector] = cycle;
        last_empty[drive_sector] = (fe_beat_i.ncol == 0);
      end
    end
    if (rst_ni && bin_o) begin
      if (reports_seen >= want_reports.size()) begin
        fail($sformatf("report %0d beyond the %0d expected", reports_seen, want_reports.size()));
      end else begin
        report_t r;
        longint from;
        int latency;
        r = want_reports[reports_seen];
        if (int'(bin_slot_o) != r.slot || int'(bin_value_o) != r.value)
          fail($sformatf(
               "report %0d: slot %0d bin %0d, model slot %0d bin %0d",
               reports_seen,
               bin_slot_o,
               bin_value_o,
               r.slot,
               r.value
               ));
        from = r.at_end ? last_clock[r.sector] : beat_clock[r.sector][r.column/4];
        latency = int'(cycle - from);
        latencies[latency] = latencies.exists(latency) ? latencies[latency] + 1 : 1;
        // An eos beat without columns is itself the step that ends the sector
        if (latency != ((r.at_end && !last_empty[r.sector]) ? EndLatency : WordLatency))
          fail($sformatf(
               "report %0d (sector %0d column %0d): %0d clocks after its beat",
               reports_seen,
               r.sector,
               r.column,
               latency
               ));
      end
      reports_seen++;
    end
    if (rst_ni && bank_valid_o) begin
      if (entries_seen >= want_entries.size()) begin
        fail($sformatf("bank entry %0d beyond the %0d expected", entries_seen, want_entries.size()
             ));
      end else begin
        entry_t e;
        int latency;
        e = want_entries[entries_seen];
        // The entry of segment s comes from the window whose deciding column is 1024 * s + 1
        latency = int'(cycle - beat_clock[e.sector][(1024*e.seg+1)/4]);
        if (latency != EntryLatency)
          fail($sformatf(
               "bank entry %0d (sector %0d segment %0d): %0d clocks after its beat",
               entries_seen,
               e.sector,
               e.seg,
               latency
               ));
        if (int'(bank_o.seq) != e.seq || int'(bank_o.seg) != e.seg || int'(bank_o.bank) != e.bank)
          fail($sformatf(
               "bank entry %0d: seq %0d seg %0d bank %0d, model seq %0d seg %0d bank %0d",
               entries_seen,
               bank_o.seq,
               bank_o.seg,
               bank_o.bank,
               e.seq,
               e.seg,
               e.bank
               ));
      end
      entries_seen++;
    end
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    ctx_i = '0;
    fe_beat_i = '0;
    read_table();
    read_expected();
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (4) @(negedge clk_i);
    drive();
    repeat (200) @(posedge clk_i);
    if (reports_seen != want_reports.size())
      fail($sformatf("%0d reports, model %0d", reports_seen, want_reports.size()));
    if (entries_seen != want_entries.size())
      fail($sformatf("%0d bank entries, model %0d", entries_seen, want_entries.size()));
    foreach (latencies[l]) $display("decision latency %0d clocks: %0d reports", l, latencies[l]);
    $display("%0d reports, %0d bank entries, %0d errors", reports_seen, entries_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * Timeout);
    $fatal(1, "timeout");
  end

endmodule
