# Suevite-RDC timing constraints, one 600 MHz clock (ASAP7 units are ps)

set clock_period 1667
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set_input_delay -max $input_delay_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# Before placement rst_ni has one driver for every flop, so reset is left out
# of timing. Recovery and removal need the buffered tree and are checked after
# placement without this line.
set_false_path -from [get_ports rst_ni]
