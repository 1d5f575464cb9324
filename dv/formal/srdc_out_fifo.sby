[tasks]
proof
control

[options]
proof: mode prove
control: mode bmc
control: depth 12

[engines]
proof: abc pdr
control: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
prep -flatten -top srdc_out_fifo_formal

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_ram_1r1w.sv
../../rtl/srdc_out_fifo.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_out_fifo_formal.sv
