rtl/srdc_pkg.sv
rtl/srdc_ram_pkg.sv
rtl/srdc_regs_pkg.sv
rtl/srdc_ram_1p.sv
rtl/srdc_ram_1r1w.sv
rtl/srdc_fifo.sv
rtl/srdc_regs.sv
rtl/srdc_sector_counters.sv
rtl/srdc_sequencer.sv
