[tasks]
proof
control
control_room

[options]
proof: mode prove
proof: depth 2
control: mode bmc
control: depth 8
control_room: mode bmc
control_room: depth 12

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS -DFORMAL srdc_pkg.sv srdc_fifo.sv srdc_detector_stubs.sv srdc_dispatch.sv srdc_detector.sv srdc_detector_formal.sv --top srdc_detector_formal
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_pkg.sv srdc_fifo.sv srdc_detector_stubs.sv srdc_dispatch.sv srdc_detector.sv srdc_detector_formal.sv --top srdc_detector_formal
control_room: read_slang -DSYNTHESIS -DFORMAL -DCONTROL_ROOM srdc_pkg.sv srdc_fifo.sv srdc_detector_stubs.sv srdc_dispatch.sv srdc_detector.sv srdc_detector_formal.sv --top srdc_detector_formal
prep -flatten -top srdc_detector_formal
setundef -undriven -anyseq
memory_map
opt -fast

[files]
../../rtl/srdc_pkg.sv
../../rtl/srdc_assert.svh
../../rtl/srdc_fifo.sv
../../rtl/srdc_dispatch.sv
../../rtl/srdc_detector.sv
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_detector_stubs.sv
../../dv/formal/srdc_detector_formal.sv
