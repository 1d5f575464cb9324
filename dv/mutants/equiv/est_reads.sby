# Run from build/mutants/equiv, next to the copies that prove.py writes
[tasks]
m60 proof
m62 proof
m60_control control
m62_control control

[options]
proof: mode prove
proof: depth 2
control: mode bmc
control: depth 12

[engines]
smtbmc yices

[script]
m60: read_slang -DSYNTHESIS -DMUTANT_M60 srdc_pkg.sv srdc_eq_pkg.sv srdc_est_pkg.sv srdc_fifo.sv srdc_offset_products.sv srdc_offset_windows.sv srdc_offset_dec.sv srdc_offset_est_m60.sv --top srdc_offset_est
m62: read_slang -DSYNTHESIS -DMUTANT_M62 srdc_pkg.sv srdc_eq_pkg.sv srdc_est_pkg.sv srdc_offset_products_m62.sv --top srdc_offset_products
m60_control: read_slang -DSYNTHESIS -DMUTANT_M60 -DCONTROL srdc_pkg.sv srdc_eq_pkg.sv srdc_est_pkg.sv srdc_fifo.sv srdc_offset_products.sv srdc_offset_windows.sv srdc_offset_dec.sv srdc_offset_est_m60.sv --top srdc_offset_est
m62_control: read_slang -DSYNTHESIS -DMUTANT_M62 srdc_pkg.sv srdc_eq_pkg.sv srdc_est_pkg.sv srdc_offset_products_m62_control.sv --top srdc_offset_products
m60: prep -flatten -top srdc_offset_est
m60_control: prep -flatten -top srdc_offset_est
m62: prep -flatten -top srdc_offset_products
m62_control: prep -flatten -top srdc_offset_products
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_eq_pkg.sv
../../../rtl/srdc_est_pkg.sv
../../../rtl/srdc_fifo.sv
../../../rtl/srdc_offset_products.sv
../../../rtl/srdc_offset_windows.sv
../../../rtl/srdc_offset_dec.sv
../../../rtl/srdc_assert.svh
m60: srdc_offset_est_m60.sv
m62: srdc_offset_products_m62.sv
m60_control: srdc_offset_est_m60.sv
m62_control: srdc_offset_products_m62_control.sv
est_reads.svh
