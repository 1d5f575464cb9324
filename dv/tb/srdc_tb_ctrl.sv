// Disk-controller model: read gate playback and descriptor pushes
module srdc_tb_ctrl
  import srdc_tb_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  int              play_clock_i,
    output logic            read_gate_o,
    output logic            desc_valid_o,
    input  logic            desc_ready_i,
    output srdc_pkg::desc_t desc_o
);
  typedef struct {
    sector_plan sector;
    int not_before;
  } pending_t;

  media_plant plant;
  pending_t pending[$];
  sector_log accepted;
  int clock;
  int log_fd;
  int valid_gap_pct = 0;
  random_source gaps;

  initial begin
    read_gate_o = 0;
    desc_valid_o = 0;
    desc_o = '0;
    log_fd = 0;
    gaps = new(1);
    accepted = new();
  end

  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) clock <= 0;
    else clock <= clock + 1;

  function automatic srdc_pkg::desc_t pack(sector_plan sector);
    srdc_pkg::desc_t desc;
    desc.tag = srdc_pkg::TagW'(sector.tag);
    desc.mode = srdc_pkg::mode_e'(sector.mode);
    desc.length = srdc_pkg::LenW'(sector.length);
    desc.bank_auto = sector.bank_auto;
    desc.bank_init = srdc_pkg::BankW'(sector.bank_init);
    desc.lms_en = sector.lms_en;
    desc.last = sector.last;
    return desc;
  endfunction

  // Queue every descriptor of a read, each released at its own clock
  function automatic void plan_read(read_plan read);
    foreach (read.sectors[s]) begin
      pending_t entry;
      entry.sector = read.sectors[s];
      entry.not_before = 0;
      if (!read.sectors[s].send_desc) continue;
      if (read.sectors[s].desc_delay >= 0)
        entry.not_before = read.sectors[s].start_clock + read.sectors[s].desc_delay;
      pending.push_back(entry);
    end
  endfunction

  function automatic void drop_pending();
    pending.delete();
  endfunction

  // Handshake
  bit taken;

  always @(posedge clk_i) begin
    sector_plan sector;
    if (rst_ni && desc_valid_o && desc_ready_i) begin
      sector = pending[0].sector;
      if (log_fd != 0)
        $fwrite(
            log_fd,
            "%0d %0d %0d %0d %0d %0d %0d %0d\n",
            clock,
            sector.tag,
            sector.mode,
            sector.length,
            sector.bank_auto,
            sector.bank_init,
            sector.lms_en,
            sector.last
        );
      accepted.items.push_back(sector);
      void'(pending.pop_front());
      taken = 1;
    end
  end

  // Drive on the falling edge. A presented descriptor is held until taken, through a reset too.
  always @(negedge clk_i) begin
    logic valid;
    valid = desc_valid_o && !taken;
    taken = 0;
    if (plant != null && play_clock_i < plant.gate.size()) read_gate_o <= plant.gate[play_clock_i];
    if (!valid && pending.size() > 0 && play_clock_i >= pending[0].not_before && gaps.below(
            100
        ) >= valid_gap_pct) begin
      valid = 1;
      desc_o <= pack(pending[0].sector);
    end
    desc_valid_o <= valid;
  end

endmodule
