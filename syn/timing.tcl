# Slow-corner timing of the synthesized netlist, before placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set path_count 20
if { [info exists ::env(SRDC_PATHS)] } {
  set path_count $::env(SRDC_PATHS)
}

# The netlist is timed as Yosys left it, with ideal wires and ABC's buffer
# chains on high-fanout nets. The resizer cannot build trees before placement.

# Here rst_ni still drives every flop from one net, so we leave reset out of
# timing. Layout buffers the reset tree and checks recovery and removal
# with the same constraints and no such exception.
set_false_path -from [get_ports rst_ni]

# Summary
set out [open $report_file w]
puts $out "Corner WC, clock clk_i period [get_property [get_clocks clk_i] period] ps"
puts $out "Worst setup slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts $out "Total negative setup slack [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
puts $out "Setup violating endpoints [sta::endpoint_violation_count max]"
close $out

# Worst paths
report_checks -corner WC -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} \
  -digits 1 >> $report_file

# Engine loops
# Yosys renames a register after the output port it drives, so the previous
# lag-two register is l2_prev_o in the netlist.
set loops {
  "ACS loop"
  {*u_acs/cand_q* *u_acs/pm_hot_q* *u_acs/pm_pen_q* *u_acs/dec_hot_q* *u_acs/sq_hold_q*}
  {*u_acs/cand_q* *u_acs/pm_hot_q* *u_acs/dec_hot_q* *u_acs/better_q*}
  "Decision to next candidates"
  {*u_acs/dec_hot_q* *u_acs/l2_hold_q* *u_l2/m2_step_q* *u_l2/l2_prev_o*}
  {*u_cand/square_*}
}
foreach {name from_patterns to_patterns} $loops {
  set from_cells [get_cells -quiet -hierarchical $from_patterns]
  set to_cells [get_cells -quiet -hierarchical $to_patterns]
  set out [open $report_file a]
  puts $out "\n==== $name: [llength $from_cells] start and [llength $to_cells] end registers"
  close $out
  if { [llength $from_cells] > 0 && [llength $to_cells] > 0 } {
    report_checks -corner WC -path_delay max -from $from_cells -to $to_cells \
      -fields {fanout} -digits 1 >> $report_file
  }
}

# Hold at the fast corner
report_checks -corner BC -path_delay min -group_path_count 5 -digits 1 >> $report_file

if { [sta::worst_slack_cmd max] < 0 } {
  puts "Setup fails at the slow corner, see $report_file"
  exit 1
}
