# Run from build/mutants/equiv, next to the copy that prove.py writes
[tasks]
proof
control

[options]
proof: mode prove
proof: depth 2
control: mode bmc
control: depth 8

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS srdc_pkg.sv srdc_fe_pkg.sv srdc_fifo.sv srdc_col_assembly_m56.sv --top srdc_col_assembly
control: read_slang -DSYNTHESIS -DCONTROL srdc_pkg.sv srdc_fe_pkg.sv srdc_fifo.sv srdc_col_assembly_m56.sv --top srdc_col_assembly
prep -flatten -top srdc_col_assembly
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_fe_pkg.sv
../../../rtl/srdc_fifo.sv
../../../rtl/srdc_assert.svh
srdc_col_assembly_m56.sv
slip_reads.svh
