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
# Every combinational arc of the model is traced once, from its input bit to
# its output bit, and listed with the instances of units below this one that
# the path passes. A unit without units below has nothing to trace.
set children {}
foreach stem $::env(MODEL_CHILDREN) {
  lappend children [file tail $stem]
}

set arcs {}
if { [llength $children] > 0 } {
  set model [open $out/${top}_slow.lib r]
  set pin {}
  set related {}
  while { [gets $model line] >= 0 } {
    if { [regexp {^\s*pin\("([^"]+)"\)} $line -> name] } {
      set pin $name
    } elseif { [regexp {^\s*related_pin\s*:\s*"([^"]+)"} $line -> name] } {
      set related $name
    } elseif { [regexp {^\s*timing_type\s*:\s*(\w+)} $line -> kind] } {
      if { $kind eq "combinational" } {
        lappend arcs [list $related $pin]
      }
      set related {}
    }
  }
  close $model
}

set report [open $out/through.txt w]
foreach arc $arcs {
  lassign $arc start end
  set ends [find_timing_paths -from [get_ports $start] -to [get_ports $end] -unconstrained \
              -path_delay max]
  if { [llength $ends] == 0 } {
    puts $report "untraced $start $end"
    continue
  }
  set passed {}
  foreach pin [[[lindex $ends 0] path] pins] {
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
