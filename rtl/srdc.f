rtl/srdc_pkg.sv
rtl/srdc_ram_pkg.sv
rtl/srdc_regs_pkg.sv
rtl/srdc_fe_pkg.sv
rtl/srdc_eq_pkg.sv
rtl/srdc_est_pkg.sv
rtl/srdc_ram_1p.sv
rtl/srdc_ram_1r1w.sv
rtl/srdc_fifo.sv
rtl/srdc_regs.sv
rtl/srdc_sector_counters.sv
rtl/srdc_sequencer.sv
rtl/srdc_ingress.sv
rtl/srdc_nco.sv
rtl/srdc_interp.sv
rtl/srdc_timing_loop.sv
rtl/srdc_sync_search.sv
rtl/srdc_col_assembly.sv
rtl/srdc_timing_ctrl.sv
rtl/srdc_timing.sv
rtl/srdc_frontend.sv
rtl/srdc_elastic_buf.sv
rtl/srdc_eq_ctrl.sv
rtl/srdc_eq_bank.sv
rtl/srdc_eq_fir_window.sv
rtl/srdc_eq_fir_col.sv
rtl/srdc_eq_fir_out.sv
rtl/srdc_eq_fir.sv
rtl/srdc_eq_lms.sv
rtl/srdc_eq2d.sv
rtl/srdc_offset_products.sv
rtl/srdc_offset_windows.sv
rtl/srdc_offset_dec.sv
rtl/srdc_offset_est.sv
rtl/srdc_engine_inbuf.sv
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
rtl/srdc_reassembly.sv
rtl/srdc_out_fifo.sv
rtl/srdc_dispatch.sv
rtl/srdc_detector.sv
rtl/srdc_top.sv
