rtl/srdc_pkg.sv
rtl/srdc_eq_pkg.sv
rtl/srdc_est_pkg.sv
rtl/srdc_fifo.sv
rtl/srdc_offset_products.sv
rtl/srdc_offset_windows.sv
rtl/srdc_offset_dec.sv
rtl/srdc_offset_est.sv
