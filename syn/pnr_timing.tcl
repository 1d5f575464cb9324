# Timing, area and power of a laid-out block at both corners

set stage $::env(SRDC_STAGE)
if { $stage == "route" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif { $stage == "cts" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 4_cts.odb 4_cts.sdc
  estimate_parasitics -placement
} elseif { $stage == "grt" } {
  # Sourced at the end of the flow's global-route step, with the design and
  # its global-route parasitics already in memory
  estimate_parasitics -global_routing
} else {
  error "unknown stage $stage"
}

proc report_block { stage } {
  set_propagated_clock [all_clocks]

  set report_file $::env(REPORTS_DIR)/srdc_signoff.rpt
  set out [open $report_file w]
  puts $out "Design $::env(DESIGN_NAME) stage $stage"

  # Slack per corner
  foreach corner {WC BC} {
    foreach {check min_max} {setup -max hold -min} {
      set worst [worst_slack -corner $corner $min_max]
      set total [total_negative_slack -corner $corner $min_max]
      puts $out [format "Corner %s %s worst %.1f ps total %.1f ps" $corner $check $worst $total]
    }
  }

  # Recovery and removal of the buffered reset, worst of both corners
  # A unit without a reset, or whose reset reaches only its checks, has no
  # such check
  set reset_loads {}
  foreach net [get_nets -quiet rst_ni] {
    lappend reset_loads {*}[get_pins -quiet -of_objects $net]
  }
  foreach {check min_max} {recovery max removal min} {
    if { [llength $reset_loads] == 0 } {
      puts $out "Reset $check none"
      continue
    }
    set paths [find_timing_paths -path_group asynchronous -path_delay $min_max]
    if { [llength $paths] == 0 } {
      error "no $check check found"
    }
    puts $out [format "Reset %s worst %.1f ps" $check \
      [sta::time_sta_ui [[lindex $paths 0] slack]]]
  }
  # Endpoint groups named in the config, each with its worst setup slack
  set groups [dict create]
  set entries {}
  if { [info exists ::env(SRDC_ENDPOINT_GROUPS)] } {
    set entries $::env(SRDC_ENDPOINT_GROUPS)
  }
  foreach entry $entries {
    lassign [split $entry =] group pattern
    set pins [get_pins -quiet $pattern/D]
    if { [llength $pins] == 0 } {
      error "no endpoint matches $pattern"
    }
    dict lappend groups $group {*}$pins
  }
  dict for {group pins} $groups {
    foreach corner {WC BC} {
      set paths [find_timing_paths -to $pins -path_delay max -corner $corner]
      puts $out [format "Group %s corner %s setup worst %.1f ps endpoints %d" $group $corner \
        [sta::time_sta_ui [[lindex $paths 0] slack]] [llength $pins]]
    }
  }
  puts $out "Violating endpoints setup [sta::endpoint_violation_count max]\
    hold [sta::endpoint_violation_count min]"

  # Nets without wires after routing
  set block [ord::get_db_block]
  if { $stage == "route" } {
    set unrouted 0
    foreach net [$block getNets] {
      if { [$net getSigType] != "SIGNAL" || [$net getITermCount] + [$net getBTermCount] < 2 } {
        continue
      }
      if { [$net getWire] == "NULL" } {
        incr unrouted
      }
    }
    puts $out "Unrouted nets $unrouted"
  }

  # Cells and area
  set micron [$block getDbUnitsPerMicron]
  set cell_count 0
  set macro_count 0
  set cell_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if { [$master isFiller] || $type == "CORE_WELLTAP" || [string match "ENDCAP*" $type] } {
      continue
    }
    if { [$master isBlock] } {
      incr macro_count
    } else {
      incr cell_count
    }
    set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] }]
  }
  set core [$block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] }]
  puts $out [format "Cells %d macros %d" $cell_count $macro_count]
  puts $out [format "Area %.1f um2 core %.1f um2 utilization %.1f %%" \
    [expr { $cell_area / $micron / $micron }] [expr { $core_area / $micron / $micron }] \
    [expr { 100.0 * $cell_area / $core_area }]]
  close $out

  # Power and worst paths
  foreach corner {WC BC} {
    set out [open $report_file a]
    puts $out "\nPower corner $corner"
    close $out
    report_power -corner $corner >> $report_file
  }
  dict for {group pins} $groups {
    report_checks -to $pins -corner WC -path_delay max -digits 1 -fields {fanout} >> $report_file
  }
  foreach corner {WC BC} {
    report_checks -corner $corner -path_delay max -group_path_count 1 -digits 1 \
      -fields {fanout} >> $report_file
    report_checks -corner $corner -path_delay min -group_path_count 1 -digits 1 >> $report_file
  }
}

# A failed report must not take the global-route result down with it, so the
# error goes into the report, where pnr_report.py finds the lines missing.
if { [catch { report_block $stage } message] } {
  foreach channel [file channels file*] {
    close $channel
  }
  set out [open $::env(REPORTS_DIR)/srdc_signoff.rpt a]
  puts $out "Timing report failed: $message"
  close $out
  if { $stage != "grt" } {
    error $message
  }
}
