# =============================================================================
# repair.tcl : OpenROAD buffering and hold repair before placement
# =============================================================================
# Environment: REPAIR_TOP, REPAIR_NETLIST, REPAIR_OUT, REPAIR_SDC,
# REPAIR_SLOW_LIBS, REPAIR_FAST_LIBS, REPAIR_MACRO_LIBS, REPAIR_LEFS and
# REPAIR_ABSTRACTS (LEF and Liberty stems of the units below this one).

set out $::env(REPAIR_OUT)
set port_buffer BUFx2_ASAP7_75t_R

# =============================================================================
# Corners, cells and netlist
# =============================================================================
define_corners slow fast

foreach lib $::env(REPAIR_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(REPAIR_FAST_LIBS) {
  read_liberty -corner fast $lib
}

# macro and unit views stand for both corners
foreach lib $::env(REPAIR_MACRO_LIBS) {
  read_liberty -corner slow $lib
  read_liberty -corner fast $lib
}
foreach stem $::env(REPAIR_ABSTRACTS) {
  read_liberty -corner slow $stem.lib
  read_liberty -corner fast $stem.lib
}

foreach lef $::env(REPAIR_LEFS) {
  read_lef $lef
}
foreach stem $::env(REPAIR_ABSTRACTS) {
  read_lef $stem.lef
}

read_verilog $::env(REPAIR_NETLIST)
link_design $::env(REPAIR_TOP)
read_sdc $::env(REPAIR_SDC)

# =============================================================================
# Repair
# =============================================================================
proc figures { stage } {
  global out
  set report [open $out/repair_$stage.txt w]
  puts $report "setup_wns_slow [worst_slack -corner slow -max]"
  puts $report "hold_wns_fast [worst_slack -corner fast -min]"
  puts $report "setup_tns_slow [total_negative_slack -corner slow -max]"
  puts $report "hold_tns_fast [total_negative_slack -corner fast -min]"
  puts $report "instances [llength [get_cells *]]"
  close $report
}

figures before
report_checks -corner slow -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout net} -digits 1 > $out/setup_slow_before.rpt

# One buffer on every port, so the parent sees one known load per port bit
# and this unit's own fan-out trees start inside it.
buffer_ports -inputs -outputs -buffer_cell $port_buffer

# No placement exists, so nets have no wire load and repair_design works
# from pin capacitance and slew alone. Without -pre_placement it only resizes
# gates on an unplaced netlist and builds no buffer tree (tol_commit kept one
# gate on 288 macro address pins).
repair_design -pre_placement -verbose
repair_timing -hold -verbose

figures after

write_verilog $out/repaired.v
puts "repair done"
