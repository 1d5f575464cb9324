# Hold at the ports of a block after CTS, from its own flop and from the ideal edge

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
set_propagated_clock [all_clocks]

# Reset is a chip pin and keeps the ideal edge
set inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] != "rst_ni" } {
    lappend inputs $port
  }
}

proc worst { paths } {
  if { [llength $paths] == 0 } {
    error "no path found"
  }
  return [format "%.1f ps" [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

foreach corner {WC BC} {
  puts "Ports corner $corner input hold worst\
    [worst [find_timing_paths -from $inputs -path_delay min -corner $corner]]\
    output hold worst [worst [find_timing_paths -to [all_outputs] -path_delay min -corner $corner]]"
}

# The same inputs timed from the ideal edge at clk_i, as before
set_input_delay -min 60 -clock clk_i $inputs
foreach corner {WC BC} {
  puts "Ports corner $corner input hold from the ideal edge worst\
    [worst [find_timing_paths -from $inputs -path_delay min -corner $corner]]"
}
