[tasks]
proof
order
control
control_order

[options]
proof: mode prove
proof: depth 2
order: mode prove
order: depth 2
control: mode bmc
control: depth 8
control_order: mode bmc
control_order: depth 8

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_fifo.sv srdc_reassembly.sv srdc_reassembly_formal.sv --top srdc_reassembly_formal
order: read_slang -DSYNTHESIS -DFORMAL -DORDER srdc_pkg.sv srdc_fifo.sv srdc_reassembly.sv srdc_reassembly_formal.sv --top srdc_reassembly_formal
control_order: read_slang -DSYNTHESIS -DFORMAL -DORDER -DCONTROL_ORDER srdc_pkg.sv srdc_fifo.sv srdc_reassembly.sv srdc_reassembly_formal.sv --top srdc_reassembly_formal
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_pkg.sv srdc_fifo.sv srdc_reassembly.sv srdc_reassembly_formal.sv --top srdc_reassembly_formal
prep -flatten -top srdc_reassembly_formal
memory_map
opt -fast

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_fifo.sv
../../rtl/srdc_reassembly.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_reassembly_formal.sv
