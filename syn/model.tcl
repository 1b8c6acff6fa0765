# =============================================================================
# model.tcl : OpenSTA timing model of one repaired unit
# =============================================================================
# Environment: MODEL_TOP, MODEL_NETLIST, MODEL_SDC, MODEL_OUT, MODEL_SLOW_LIBS,
# MODEL_FAST_LIBS, MODEL_MACRO_LIBS and MODEL_CHILDREN (model stems of the
# units below this one, each with a _slow.lib and a _fast.lib).

set top $::env(MODEL_TOP)
set out $::env(MODEL_OUT)

# =============================================================================
# Corners and design
# =============================================================================
define_corners slow fast

foreach lib $::env(MODEL_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(MODEL_FAST_LIBS) {
  read_liberty -corner fast $lib
}

# typical-corner macro views stand for both corners, as in sta.tcl
foreach lib $::env(MODEL_MACRO_LIBS) {
  read_liberty -corner slow $lib
  read_liberty -corner fast $lib
}

foreach stem $::env(MODEL_CHILDREN) {
  read_liberty -corner slow ${stem}_slow.lib
  read_liberty -corner fast ${stem}_fast.lib
}

read_verilog $::env(MODEL_NETLIST)
link_design -no_black_boxes $top

# The parent times the driver into every input pin, so no driving cell
set tol_model_ports 1
read_sdc $::env(MODEL_SDC)

# =============================================================================
# Models
# =============================================================================
# Port-to-register paths become setup and hold checks on the unit's clock
# pin, register-to-port paths clock-to-output arcs over the output load and
# port-to-port paths combinational arcs. Macros count as registers.
write_timing_model -scene slow -library_name ${top}_slow -cell_name $top $out/${top}_slow.lib
write_timing_model -scene fast -library_name ${top}_fast -cell_name $top $out/${top}_fast.lib

# =============================================================================
# Port-to-port paths and the units they pass
# =============================================================================
# Up to 64 paths of distinct pins to every output, each listed with the
# instances of units below this one that it passes.
set children {}
foreach stem $::env(MODEL_CHILDREN) {
  lappend children [file tail $stem]
}

set report [open $out/through.txt w]
set ends [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained \
            -path_delay max -group_path_count 1000000 -endpoint_path_count 64 \
            -unique_paths_to_endpoint]
foreach path_end $ends {
  set pins [[$path_end path] pins]
  set start [get_full_name [lindex $pins end]]
  set end [get_full_name [lindex $pins 0]]
  set passed {}
  foreach pin $pins {
    set name [get_full_name $pin]
    if { [string first "/" $name] < 0 } {
      continue
    }
    set instance [get_cells -of_objects $pin]
    set cell [get_property $instance ref_name]
    if { $cell in $children } {
      set entry "[get_full_name $instance]:$cell"
      if { $entry ni $passed } {
        lappend passed $entry
      }
    }
  }
  puts $report "path $start $end [lreverse $passed]"
}
puts $report "end"
close $report

puts "model done"
