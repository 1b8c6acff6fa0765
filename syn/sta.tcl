# =============================================================================
# sta.tcl : OpenSTA setup and hold at the slow and fast corners
# =============================================================================
# Environment: STA_TOP, STA_NETLISTS, STA_SDC, STA_SLOW_LIBS, STA_FAST_LIBS,
# STA_MACRO_LIBS, STA_ABSTRACTS (Liberty views of units left as black boxes),
# STA_MODELS (timing model stems of units below, each with a _slow.lib and a
# _fast.lib) and STA_OUT.

set out $::env(STA_OUT)

# =============================================================================
# Corners and design
# =============================================================================
define_corners slow fast

foreach lib $::env(STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(STA_FAST_LIBS) {
  read_liberty -corner fast $lib
}

# The platform gives one Liberty view per RAM macro, characterised at its
# typical condition (tt_1.0_25.0, 0.7 V), and none at SS or FF. That view
# stands for the macro at both corners: 218 ps clock to read data, 50 ps
# setup and hold on every input. The views are in ns and pF, which OpenSTA
# converts.
foreach lib $::env(STA_MACRO_LIBS) {
  read_liberty -corner slow $lib
  read_liberty -corner fast $lib
}

# A unit timed alone sees the units below it as cells without arcs
foreach lib $::env(STA_ABSTRACTS) {
  read_liberty -corner slow $lib
  read_liberty -corner fast $lib
}

# A unit timed with the units below it sees them through their models
foreach stem $::env(STA_MODELS) {
  read_liberty -corner slow ${stem}_slow.lib
  read_liberty -corner fast ${stem}_fast.lib
}

# every instance must resolve to a cell or a module
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# =============================================================================
# Reports
# =============================================================================
proc section { name } {
  puts "=== $name"
}

set fields {fanout net}

# reporting groups, so port budgets and register paths are listed apart
proc path_group { name from to } {
  # group_path fails on an empty end, as in a unit without registers
  if { [llength $from] > 0 && [llength $to] > 0 } {
    group_path -name $name -from $from -to $to
  }
}

path_group in2reg  [all_inputs]    [all_registers]
path_group reg2out [all_registers] [all_outputs]
path_group in2out  [all_inputs]    [all_outputs]
path_group reg2reg [all_registers] [all_registers]

set report [open $out/sta_summary.txt w]
puts $report "setup_wns_slow [worst_slack -corner slow -max]"
puts $report "setup_tns_slow [total_negative_slack -corner slow -max]"
puts $report "hold_wns_fast [worst_slack -corner fast -min]"
puts $report "hold_tns_fast [total_negative_slack -corner fast -min]"
puts $report "setup_wns_fast [worst_slack -corner fast -max]"
puts $report "hold_wns_slow [worst_slack -corner slow -min]"
close $report

section "setup slow"
report_checks -corner slow -path_delay max -group_path_count 3 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields $fields -digits 1 \
  > $out/setup_slow.rpt

section "hold fast"
report_checks -corner fast -path_delay min -group_path_count 3 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields $fields -digits 1 \
  > $out/hold_fast.rpt

section "setup slow endpoints"
report_checks -corner slow -path_delay max -group_path_count 200 \
  -endpoint_path_count 1 -format end -slack_max 0 > $out/setup_slow_failing.rpt

section "hold fast endpoints"
report_checks -corner fast -path_delay min -group_path_count 200 \
  -endpoint_path_count 1 -format end -slack_max 0 > $out/hold_fast_failing.rpt

section "checks"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock \
  -loops -generated_clocks > $out/check_setup.rpt
report_tns -digits 1 >> $out/check_setup.rpt

puts "sta done"
