# Run from build/mutants/equiv, next to the copies that prove.py writes
[tasks]
proof
control

[options]
proof: mode prove
proof: depth 1
control: mode bmc
control: depth 6

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS srdc_pkg.sv srdc_fe_pkg.sv srdc_fifo.sv srdc_col_assembly.sv srdc_col_assembly_m28.sv m28_miter.sv --top srdc_m28_miter
control: read_slang -DSYNTHESIS -DOUTPUTS_ONLY srdc_pkg.sv srdc_fe_pkg.sv srdc_fifo.sv srdc_col_assembly.sv srdc_col_assembly_control.sv m28_miter.sv --top srdc_m28_miter
prep -flatten -top srdc_m28_miter
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_fe_pkg.sv
../../../rtl/srdc_fifo.sv
../../../rtl/srdc_col_assembly.sv
../../../rtl/srdc_assert.svh
srdc_col_assembly_m28.sv
srdc_col_assembly_control.sv
m28_miter.sv
