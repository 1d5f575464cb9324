# Suevite-RDC timing constraints for synthesis and layout (ASAP7 units are ps)

set clock_period 1667
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets of the specification, one line per group:
# name, port patterns, input max and min, output max and min.
# The ingress takes a chip's AFE pins straight into its input register under
# the name afe_i, so a laid-out ingress keeps the AFE budget from clk_i too.
set port_budgets {
  reset      {rst_ni}                                        400 60 {} {}
  afe        {afe_r0_i* afe_r1_i* afe_i*}                    300 60 {} {}
  controller {read_gate_i desc_valid_i desc_i* desc_ready_o} 500 60 500 -50
  axis       {m_axis_*}                                      600 60 600 -50
  apb        {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
              prdata_o* pready_o pslverr_o}                  600 60 600 -50
  interrupt  {irq_o}                                         {} {} 800 -50
}

# A unit laid out alone has ports inside the design. We leave 500 ps outside
# each of them, which also leaves room for the grant feedthroughs.
set internal_budget {500 60 500 -50}

array set claimed {}
foreach {group patterns input_max input_min output_max output_min} $port_budgets {
  foreach port [get_ports -quiet $patterns] {
    set claimed([get_full_name $port]) 1
  }
  set inputs [get_ports -quiet -filter "direction == input" $patterns]
  set outputs [get_ports -quiet -filter "direction == output" $patterns]
  if { [llength $inputs] > 0 } {
    set_input_delay -max $input_max -clock clk_i $inputs
    set_input_delay -min $input_min -clock clk_i $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -max $output_max -clock clk_i $outputs
    set_output_delay -min $output_min -clock clk_i $outputs
  }
}

set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if { ![info exists claimed([get_full_name $port])] } {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if { ![info exists claimed([get_full_name $port])] } {
    lappend unit_outputs $port
  }
}

# Inside the design a unit's ports are driven and loaded by flops on the same
# balanced tree, so we time them from the clock as it reaches one of the
# unit's own flops. Against the ideal edge at clk_i, port-fed endpoints would
# miss hold by the whole insertion delay once the tree is built.
set reference_pin {}
foreach pin [all_registers -rise_clock clk_i -clock_pins] {
  if { [string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference_pin $pin
    break
  }
}
if { [llength $unit_inputs] + [llength $unit_outputs] > 0 && $reference_pin == {} } {
  error "no flop to time the unit's ports from"
}

# Ports of a unit
lassign $internal_budget input_max input_min output_max output_min
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max $input_max -clock clk_i -reference_pin $reference_pin $unit_inputs
  set_input_delay -min $input_min -clock clk_i -reference_pin $reference_pin $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max $output_max -clock clk_i -reference_pin $reference_pin $unit_outputs
  set_output_delay -min $output_min -clock clk_i -reference_pin $reference_pin $unit_outputs
}

# Drive and load at every port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
