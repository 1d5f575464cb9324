# Run from build/mutants/equiv, next to the copies that prove.py writes
[tasks]
m33 proof
m34 proof
m33_control control
m34_control control

[options]
proof: mode prove
proof: depth 1
control: mode bmc
control: depth 8

[engines]
smtbmc bitwuzla

[script]
m33: read_slang -DSYNTHESIS -DMUTANT_M33 srdc_pkg.sv srdc_eq_pkg.sv srdc_eq_lms.sv srdc_eq_lms_m33.sv lms_miter.sv --top srdc_lms_miter
m34: read_slang -DSYNTHESIS srdc_pkg.sv srdc_eq_pkg.sv srdc_eq_lms.sv srdc_eq_lms_m34.sv lms_miter.sv --top srdc_lms_miter
m33_control: read_slang -DSYNTHESIS -DMUTANT_M33 -DCONTROL srdc_pkg.sv srdc_eq_pkg.sv srdc_eq_lms.sv srdc_eq_lms_m33.sv lms_miter.sv --top srdc_lms_miter
m34_control: read_slang -DSYNTHESIS -DCONTROL -DDROP_FIRST_SOS srdc_pkg.sv srdc_eq_pkg.sv srdc_eq_lms.sv srdc_eq_lms_m34.sv lms_miter.sv --top srdc_lms_miter
prep -flatten -top srdc_lms_miter
memory_map
opt -fast

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_eq_pkg.sv
../../../rtl/srdc_eq_lms.sv
../../../rtl/srdc_assert.svh
m33: srdc_eq_lms_m33.sv
m34: srdc_eq_lms_m34.sv
m33_control: srdc_eq_lms_m33.sv
m34_control: srdc_eq_lms_m34.sv
lms_miter.sv
