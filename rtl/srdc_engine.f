rtl/srdc_pkg.sv
rtl/srdc_engine_ctl.sv
rtl/srdc_engine_bm.sv
rtl/srdc_engine_cand.sv
rtl/srdc_engine_acs.sv
rtl/srdc_engine_runner.sv
rtl/srdc_engine_l2.sv
rtl/srdc_engine_best.sv
rtl/srdc_engine.sv
