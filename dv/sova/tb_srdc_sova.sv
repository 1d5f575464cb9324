// Unit testbench of srdc_sova, driven from a step file written by gen_sova_cases.py
module tb_srdc_sova;
  import srdc_pkg::*;

  localparam int unsigned ObAddrW = 8;
  localparam int unsigned WordsPerBlock = BlockLen / ColsPerBeat;
  localparam int unsigned Areas = 16;
  localparam int unsigned DrainClocks = 2000;
  localparam int unsigned ReaderTimeout = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #1 clk = ~clk;

  logic stp_valid = 1'b0;
  logic stp_pad = 1'b0;
  surv_t [NumStates-1:0] stp_row = '0;
  logic stp_erase = 1'b0;
  logic [StateW-1:0] stp_best = '0;
  logic stp_first = 1'b0;
  seg_hdr_t stp_hdr = '0;
  logic stp_last = 1'b0;

  logic ob_re = 1'b0;
  logic [ObAddrW-1:0] ob_raddr = '0;
  logic [63:0] ob_rdata;
  logic ob_blk_done;
  logic [6:0] ob_blk_ncol;
  logic ob_blk_seg_last;
  logic ob_blk_read = 1'b0;
  logic ob_room;
  logic overrun;

  srdc_sova u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .stp_valid_i      (stp_valid),
      .stp_pad_i        (stp_pad),
      .stp_row_i        (stp_row),
      .stp_erase_i      (stp_erase),
      .stp_best_i       (stp_best),
      .stp_first_i      (stp_first),
      .stp_hdr_i        (stp_hdr),
      .stp_last_i       (stp_last),
      .ob_re_i          (ob_re),
      .ob_raddr_i       (ob_raddr),
      .ob_rdata_o       (ob_rdata),
      .ob_blk_done_o    (ob_blk_done),
      .ob_blk_ncol_o    (ob_blk_ncol),
      .ob_blk_seg_last_o(ob_blk_seg_last),
      .ob_blk_read_i    (ob_blk_read),
      .ob_room_o        (ob_room),
      .overrun_o        (overrun)
  );

  int out_fd;
  int errors = 0;
  int max_stall = 0;
  bit hold_reader = 1'b0;
  bit reader_held = 1'b0;
  int overruns = 0;
  int blocks_done = 0;
  int unsigned seed = 1;
  int unsigned hold_clocks = 0;
  bit honour_room = 1'b0;
  int room_waits = 0;

  // Reassembly stand-in: reads done blocks in order, with random stalls
  typedef struct {
    int ncol;
    bit seg_last;
  } block_t;

  block_t done_queue[$];
  block_t current;
  bit reading = 1'b0;
  bit capture = 1'b0;
  int area = 0;
  int word = 0;
  int capture_word = 0;
  int stall = 0;
  int blocks_read = 0;

  initial
    forever begin
      @(posedge clk);
      if (rst_n && !flush && ob_blk_done) begin
        done_queue.push_back('{ncol: int'(ob_blk_ncol), seg_last: ob_blk_seg_last});
        blocks_done++;
      end
      if (rst_n && overrun) begin
        overruns++;
        if (!hold_reader) begin
          $display("ERROR: output buffer overrun at %0t", $time);
          errors++;
        end
      end
    end

  initial
    forever begin
      @(negedge clk);
      ob_blk_read = 1'b0;
      ob_re = 1'b0;
      if (!rst_n || flush) begin
        done_queue.delete();
        reading = 1'b0;
        capture = 1'b0;
        area = 0;
      end else begin
        // Read data of the word asked for one clock earlier
        if (capture) begin
          capture = 1'b0;
          for (int i = 0; i < ColsPerBeat; i++) begin
            automatic int column = capture_word * ColsPerBeat + i;
            if (column < current.ncol) begin
              $fdisplay(out_fd, "C %02x %02x", ob_rdata[16*i+:8], ob_rdata[16*i+8+:8]);
            end
          end
          if (capture_word == (current.ncol + ColsPerBeat - 1) / ColsPerBeat - 1) begin
            $fdisplay(out_fd, "B %0d %0d", current.ncol, current.seg_last);
            ob_blk_read = 1'b1;
            blocks_read++;
          end
        end

        if (reading) begin
          if (stall > 0) begin
            stall--;
          end else begin
            ob_re = 1'b1;
            ob_raddr = ObAddrW'(area * WordsPerBlock + word);
            capture = 1'b1;
            capture_word = word;
            word++;
            if (word * ColsPerBeat >= current.ncol) begin
              reading = 1'b0;
              area = (area + 1) % Areas;
            end else begin
              stall = ($urandom % 8 == 0) ? 1 : 0;
            end
          end
        end else if (done_queue.size() > 0 && !reader_held) begin
          current = done_queue.pop_front();
          reading = 1'b1;
          word = 0;
          // Stall at random, but never so long that the sixteen areas run out. A block
          // arrives at most every 64 clocks, and the one being read and the one being
          // decoded hold areas too.
          stall = (max_stall > 0 && $urandom % 4 == 0) ? int'($urandom % max_stall) : 0;
          if (stall > (int'(Areas) - 3 - done_queue.size()) * int'(BlockLen)) begin
            stall = (int'(Areas) - 3 - done_queue.size()) * int'(BlockLen);
          end
        end
      end
    end

  // Step driver. A reset or flush ends at the negedge that applies the next line,
  // so that line lands in the first clock after it.
  int steps_fd;
  int status;
  string kind;
  string steps_path;
  string out_path;
  int unsigned valid_field;
  int unsigned pad_field;
  int unsigned first_field;
  int unsigned last_field;
  int unsigned erase_field;
  int unsigned best_field;
  int unsigned hdr_first;
  int unsigned hdr_conv;
  int unsigned hdr_shift;
  logic [NumStates*16-1:0] row_field;
  int count;

  task automatic idle_inputs();
    stp_valid = 1'b0;
    stp_pad   = 1'b0;
    stp_first = 1'b0;
    stp_last  = 1'b0;
    stp_erase = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("steps=%s", steps_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(
          1,
          "usage: +steps=FILE +out=FILE [+seed=N] [+max_stall=N] [+hold_reader] [+hold_clocks=N] [+honour_room]");
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_stall=%d", max_stall));
    // A reader held until the stream ends makes the output buffer overrun
    if ($test$plusargs("hold_reader")) begin
      hold_reader = 1'b1;
      reader_held = 1'b1;
    end
    // A reader held for a while, against a driver that starts no body block without room as the
    // engine does, must give every block intact
    void'($value$plusargs("hold_clocks=%d", hold_clocks));
    honour_room = $test$plusargs("honour_room");
    if (hold_clocks > 0) begin
      reader_held = 1'b1;
      fork
        begin
          repeat (hold_clocks) @(negedge clk);
          reader_held = 1'b0;
        end
      join_none
    end
    void'($urandom(seed));
    steps_fd = $fopen(steps_path, "r");
    out_fd   = $fopen(out_path, "w");
    if (steps_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", steps_path, out_path);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      status = $fscanf(steps_fd, "%s", kind);
      if (status != 1) begin
        $fatal(1, "step file ends without E");
      end
      @(negedge clk);
      idle_inputs();
      flush = 1'b0;
      rst_n = 1'b1;
      if (kind == "S") begin
        status = $fscanf(
            steps_fd,
            "%d %d %d %d %d %d %d %d %d %h",
            valid_field,
            pad_field,
            first_field,
            last_field,
            erase_field,
            best_field,
            hdr_first,
            hdr_conv,
            hdr_shift,
            row_field
        );
        if (status != 10) begin
          $fatal(1, "bad step line");
        end
        if (honour_room && valid_field[0] && !pad_field[0] && u_dut.row_q == '0) begin
          for (int waited = 0; !ob_room; waited++) begin
            if (waited > int'(hold_clocks + ReaderTimeout)) begin
              $fatal(1, "no output room for %0d clocks", waited);
            end
            room_waits++;
            @(negedge clk);
          end
        end
        stp_valid = valid_field[0];
        stp_pad = pad_field[0];
        stp_first = first_field[0];
        stp_last = last_field[0];
        stp_erase = erase_field[0];
        stp_best = StateW'(best_field);
        stp_hdr = '0;
        stp_hdr.first = hdr_first[0];
        stp_hdr.conv = hdr_conv[0];
        stp_hdr.llr_shift = LlrShiftW'(hdr_shift);
        stp_row = row_field;
      end else if (kind == "I") begin
        status = $fscanf(steps_fd, "%d", count);
        repeat (count - 1) @(negedge clk);
      end else if (kind == "F") begin
        flush = 1'b1;
        $fdisplay(out_fd, "F");
      end else if (kind == "R") begin
        status = $fscanf(steps_fd, "%d", count);
        rst_n  = 1'b0;
        $fdisplay(out_fd, "F");
        repeat (count - 1) @(negedge clk);
      end else if (kind == "E") begin
        break;
      end else begin
        $fatal(1, "unknown step line %s", kind);
      end
    end

    // Pad steps until every traceback has finished and been read
    for (int i = 0; i < DrainClocks; i++) begin
      @(negedge clk);
      flush = 1'b0;
      stp_valid = 1'b1;
      stp_pad = 1'b1;
      stp_first = 1'b0;
      stp_last = 1'b0;
    end
    @(negedge clk);
    idle_inputs();
    reader_held = 1'b0;
    for (int i = 0; i < ReaderTimeout; i++) begin
      if (!reading && !capture && done_queue.size() == 0) break;
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (reading || done_queue.size() != 0) begin
      $display("ERROR: blocks still waiting to be read");
      errors++;
    end
    if (honour_room && room_waits == 0) begin
      $display("ERROR: no block waited for output room");
      errors++;
    end
    $fdisplay(out_fd, "O %0d %0d", overruns, blocks_done);
    $fdisplay(out_fd, "END %0d", errors);
    $fclose(out_fd);
    $display("tb_srdc_sova: %0d blocks read, %0d clocks waiting for room, %0d errors", blocks_read,
             room_waits, errors);
    if (errors != 0) begin
      $fatal(1, "tb_srdc_sova failed");
    end
    $finish;
  end

endmodule
