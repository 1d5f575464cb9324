# Elaboration check: no latch, combinational loop, undriven or multiply driven net
read_slang -f rtl/srdc.f -I rtl -D SYNTHESIS --top srdc_top
hierarchy -check -top srdc_top
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
