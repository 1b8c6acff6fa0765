# =============================================================================
# corners.tcl : per-corner slack and routing summary after the final report
# =============================================================================
# Sourced by the flow as POST_FINAL_REPORT_TCL, with the final design,
# parasitics and every corner of CORNERS loaded. The flow's own reports
# merge the corners, so each corner is reported here on its own.

set summary_file $::env(REPORTS_DIR)/6_corners.rpt
set paths_file   $::env(REPORTS_DIR)/6_corner_paths.rpt
set summary [open $summary_file w]

# =============================================================================
# Clock
# =============================================================================
foreach clock [all_clocks] {
  puts $summary [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# =============================================================================
# Slack per corner
# =============================================================================
file delete $paths_file
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack -corner $corner $min_max]
    set tns [total_negative_slack -corner $corner $min_max]
    puts $summary [format "corner %s %s worst_slack %.1f tns %.1f" $corner $check $worst $tns]
    report_checks -corner $corner -path_delay [string range $min_max 1 end] \
      -group_path_count 5 -fields {slew cap fanout} >> $paths_file
  }
}

# =============================================================================
# Routing
# =============================================================================
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "nets signal $signal_nets unrouted $unrouted"
puts $summary "design_is_routed [design_is_routed]"
puts $summary "instances [llength [get_cells *]]"

set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
puts $summary "macros $macros"
close $summary
