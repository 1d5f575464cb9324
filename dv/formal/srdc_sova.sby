[tasks]
proof
control

[options]
proof: mode prove
proof: depth 1
control: mode bmc
control: depth 8

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_ram_1p.sv srdc_ram_1r1w.sv srdc_traceback.sv srdc_sova_rel.sv srdc_sova_obuf.sv srdc_sova.sv srdc_sova_formal.sv --top srdc_sova_formal
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_pkg.sv srdc_ram_1p.sv srdc_ram_1r1w.sv srdc_traceback.sv srdc_sova_rel.sv srdc_sova_obuf.sv srdc_sova.sv srdc_sova_formal.sv --top srdc_sova_formal
prep -flatten -top srdc_sova_formal

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_ram_1p.sv
../../rtl/srdc_ram_1r1w.sv
../../rtl/srdc_traceback.sv
../../rtl/srdc_sova_rel.sv
../../rtl/srdc_sova_obuf.sv
../../rtl/srdc_sova.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_sova_formal.sv
