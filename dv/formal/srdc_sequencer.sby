[tasks]
proof
control
control_track

[options]
proof: mode prove
proof: depth 1
control: mode bmc
control: depth 8
control_track: mode bmc
control_track: depth 40

[engines]
proof: smtbmc bitwuzla
control: smtbmc bitwuzla
control_track: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_regs_pkg.sv srdc_fifo.sv srdc_ram_1p.sv srdc_sector_counters.sv srdc_sequencer.sv srdc_sequencer_formal.sv --top srdc_sequencer_formal
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_pkg.sv srdc_regs_pkg.sv srdc_fifo.sv srdc_ram_1p.sv srdc_sector_counters.sv srdc_sequencer.sv srdc_sequencer_formal.sv --top srdc_sequencer_formal
control_track: read_slang -DSYNTHESIS -DFORMAL -DCONTROL_TRACK srdc_pkg.sv srdc_regs_pkg.sv srdc_fifo.sv srdc_ram_1p.sv srdc_sector_counters.sv srdc_sequencer.sv srdc_sequencer_formal.sv --top srdc_sequencer_formal
prep -flatten -top srdc_sequencer_formal
memory_map
opt -fast

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_regs_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_fifo.sv
../../rtl/srdc_ram_1p.sv
../../rtl/srdc_sector_counters.sv
../../rtl/srdc_sequencer.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_sequencer_formal.sv
