[tasks]
depth4
depth3
control

[options]
depth4: mode prove
depth3: mode prove
control: mode bmc
control: depth 10

[engines]
depth4: abc pdr
depth3: abc pdr
control: smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS -DFORMAL srdc_fifo.sv srdc_fifo_formal.sv --top srdc_fifo_formal -G Depth=4
depth3: read_slang -DSYNTHESIS -DFORMAL srdc_fifo.sv srdc_fifo_formal.sv --top srdc_fifo_formal -G Depth=3
control: read_slang -DSYNTHESIS -DFORMAL -DCONTROL srdc_fifo.sv srdc_fifo_formal.sv --top srdc_fifo_formal -G Depth=4
prep -flatten -top srdc_fifo_formal

[files]
../../rtl/srdc_fifo.sv
../../rtl/srdc_assert.svh
../../dv/formal/srdc_formal.svh
../../dv/formal/srdc_fifo_formal.sv
