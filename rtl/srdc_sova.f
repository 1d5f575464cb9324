rtl/srdc_pkg.sv
rtl/srdc_ram_pkg.sv
rtl/srdc_ram_1p.sv
rtl/srdc_ram_1r1w.sv
rtl/srdc_traceback.sv
rtl/srdc_sova_rel.sv
rtl/srdc_sova_obuf.sv
rtl/srdc_sova.sv
