rtl/srdc_pkg.sv
rtl/srdc_ram_pkg.sv
rtl/srdc_eq_pkg.sv
rtl/srdc_est_pkg.sv
rtl/srdc_ram_1r1w.sv
rtl/srdc_fifo.sv
rtl/srdc_elastic_buf.sv
rtl/srdc_eq_ctrl.sv
rtl/srdc_eq_bank.sv
rtl/srdc_eq_fir_window.sv
rtl/srdc_eq_fir_col.sv
rtl/srdc_eq_fir_out.sv
rtl/srdc_eq_fir.sv
rtl/srdc_eq_lms.sv
rtl/srdc_eq2d.sv
