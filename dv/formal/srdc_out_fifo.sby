[tasks]
proof
order
flush
control_close
control_order
control_flush

[options]
proof: mode prove
order: mode prove
order: depth 3
control_close: mode bmc
control_close: depth 12
control_order: mode bmc
control_order: depth 12
flush: mode prove
control_flush: mode bmc
control_flush: depth 10

[engines]
proof: abc pdr
flush: abc pdr
order: smtbmc yices
control_close: smtbmc yices
control_order: smtbmc yices
control_flush: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
order: read_slang -DSYNTHESIS -DFORMAL -DORDER srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
control_close: read_slang -DSYNTHESIS -DFORMAL -DCONTROL_CLOSE srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
control_order: read_slang -DSYNTHESIS -DFORMAL -DORDER -DCONTROL_ORDER srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
flush: read_slang -DSYNTHESIS -DFORMAL -DFLUSH srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
control_flush: read_slang -DSYNTHESIS -DFORMAL -DFLUSH -DCONTROL_FLUSH srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_formal.sv --top srdc_out_fifo_formal
prep -flatten -top srdc_out_fifo_formal
order: memory_map
order: opt -fast

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_ram_1r1w.sv
../../rtl/srdc_out_fifo.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_out_fifo_formal.sv
