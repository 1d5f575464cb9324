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
proof: read_slang -DSYNTHESIS srdc_pkg.sv srdc_fe_pkg.sv srdc_timing_loop.sv srdc_timing_loop_m54.sv loop_miter.sv --top srdc_loop_miter
control: read_slang -DSYNTHESIS -DCONTROL srdc_pkg.sv srdc_fe_pkg.sv srdc_timing_loop.sv srdc_timing_loop_m54.sv loop_miter.sv --top srdc_loop_miter
prep -flatten -top srdc_loop_miter
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_fe_pkg.sv
../../../rtl/srdc_timing_loop.sv
../../../rtl/srdc_assert.svh
srdc_timing_loop_m54.sv
loop_miter.sv
