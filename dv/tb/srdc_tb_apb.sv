// APB4 master with a log of completed writes
module srdc_tb_apb (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [15:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);
  int clock;
  int log_fd;
  int errors;
  int wait_limit = 2000;
  logic [3:0] strobe = 4'hf;

  initial begin
    psel_o = 0;
    penable_o = 0;
    pwrite_o = 0;
    paddr_o = 0;
    pwdata_o = 0;
    pstrb_o = 0;
    pprot_o = 0;
    log_fd = 0;
  end

  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) clock <= 0;
    else clock <= clock + 1;

  // A transfer cut by a hardware reset ends at once
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata, output bit error);
    int waited = 0;
    @(negedge clk_i);
    psel_o = 1;
    penable_o = 0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? data : $urandom;
    pstrb_o = write ? strobe : 4'h0;
    @(negedge clk_i);
    penable_o = 1;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        error = 1;
        rdata = 'x;
        break;
      end
      if (pready_i) begin
        rdata = prdata_i;
        error = pslverr_i;
        if (write && !error && log_fd != 0) $fwrite(log_fd, "%0d %04x %08x\n", clock, addr, data);
        break;
      end
      if (++waited > wait_limit) begin
        $error("APB %s 0x%04x: no PREADY in %0d clocks", write ? "write" : "read", addr,
               wait_limit);
        errors++;
        error = 1;
        break;
      end
    end
    @(negedge clk_i);
    psel_o = 0;
    penable_o = 0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1, addr, data, unused, error);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit error);
    transfer(0, addr, 0, data, error);
  endtask

  // Write that must succeed
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit error;
    write(addr, data, error);
    if (error) begin
      $error("APB write 0x%04x = 0x%08x got PSLVERR", addr, data);
      errors++;
    end
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    read(addr, data, error);
    if (error) begin
      $error("APB read 0x%04x got PSLVERR", addr);
      errors++;
    end
  endtask

endmodule
