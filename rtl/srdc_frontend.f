rtl/srdc_pkg.sv
rtl/srdc_fe_pkg.sv
rtl/srdc_ingress.sv
rtl/srdc_interp.sv
rtl/srdc_nco.sv
rtl/srdc_timing_loop.sv
rtl/srdc_sync_search.sv
rtl/srdc_fifo.sv
rtl/srdc_col_assembly.sv
rtl/srdc_timing_ctrl.sv
rtl/srdc_timing.sv
rtl/srdc_frontend.sv
