# Run from build/mutants/equiv, next to the patched engine copy
[tasks]
proof
cur_control
prev_control

[options]
proof: mode prove
cur_control: mode bmc
cur_control: depth 24
prev_control: mode bmc
prev_control: depth 24

[engines]
proof: abc pdr
cur_control: smtbmc yices
prev_control: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS srdc_pkg.sv srdc_engine_ctl.sv srdc_engine_bm.sv srdc_engine_cand.sv srdc_engine_acs.sv srdc_engine_runner.sv srdc_engine_l2.sv srdc_engine_best.sv srdc_engine.sv --top srdc_engine
cur_control: read_slang -DSYNTHESIS -DL2_CUR_CONTROL srdc_pkg.sv srdc_engine_ctl.sv srdc_engine_bm.sv srdc_engine_cand.sv srdc_engine_acs.sv srdc_engine_runner.sv srdc_engine_l2.sv srdc_engine_best.sv srdc_engine.sv --top srdc_engine
prev_control: read_slang -DSYNTHESIS -DL2_PREV_CONTROL srdc_pkg.sv srdc_engine_ctl.sv srdc_engine_bm.sv srdc_engine_cand.sv srdc_engine_acs.sv srdc_engine_runner.sv srdc_engine_l2.sv srdc_engine_best.sv srdc_engine.sv --top srdc_engine
prep -top srdc_engine

[files]
../../../rtl/srdc_pkg.sv
../../../rtl/srdc_engine_bm.sv
../../../rtl/srdc_engine.sv
../../../rtl/srdc_engine_cand.sv
../../../rtl/srdc_engine_acs.sv
../../../rtl/srdc_engine_runner.sv
../../../rtl/srdc_engine_l2.sv
../../../rtl/srdc_engine_best.sv
../../../rtl/srdc_assert.svh
srdc_engine_ctl.sv
l2_reset.svh
