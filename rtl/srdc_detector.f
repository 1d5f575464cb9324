rtl/srdc_pkg.sv
rtl/srdc_ram_pkg.sv
rtl/srdc_fifo.sv
rtl/srdc_ram_1p.sv
rtl/srdc_ram_1r1w.sv
rtl/srdc_engine_ctl.sv
rtl/srdc_engine_bm.sv
rtl/srdc_engine_cand.sv
rtl/srdc_engine_acs.sv
rtl/srdc_engine_runner.sv
rtl/srdc_engine_l2.sv
rtl/srdc_engine_best.sv
rtl/srdc_engine.sv
rtl/srdc_traceback.sv
rtl/srdc_sova_rel.sv
rtl/srdc_sova_obuf.sv
rtl/srdc_sova.sv
rtl/srdc_engine_inbuf.sv
rtl/srdc_reassembly.sv
rtl/srdc_out_fifo.sv
rtl/srdc_dispatch.sv
rtl/srdc_detector.sv
