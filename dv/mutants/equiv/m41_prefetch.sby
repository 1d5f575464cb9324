# Run from build/mutants/equiv, next to the copies that prove.py writes
[tasks]
proof
control

[options]
proof: mode prove
proof: depth 1
control: mode bmc
control: depth 8

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_m41.sv m41_miter.sv --top srdc_m41_miter
control: read_slang -DSYNTHESIS -DOUTPUTS_ONLY srdc_pkg.sv srdc_ram_1r1w.sv srdc_out_fifo.sv srdc_out_fifo_control.sv m41_miter.sv --top srdc_m41_miter
prep -flatten -top srdc_m41_miter
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_ram_1r1w.sv
../../../rtl/srdc_out_fifo.sv
../../../rtl/srdc_assert.svh
srdc_out_fifo_m41.sv
srdc_out_fifo_control.sv
m41_miter.sv
