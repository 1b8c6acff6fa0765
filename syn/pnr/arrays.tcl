# =============================================================================
# arrays.tcl : log the elaborated array shapes during synthesis
# =============================================================================
# Sourced by the flow as SYNTH_CANONICALIZE_TCL, right after elaboration.
# Each array is printed as "tol_array PATH DEPTH WIDTH", so the check script
# can confirm from the synthesis log that the top parameters took effect.
# The design is saved and restored around memory_collect, so the netlist
# is not changed by it. A unit with blocks then has them checked by
# blocks.tcl.

design -save tol_elaborated
memory_collect
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $path eq "" } {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr { $index - 1 }]]
  set cell [string range $path [expr { $index + 1 }] end]
  set depth [rtlil::get_param -uint $module $cell SIZE]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  puts "tol_array $module/$cell $depth $width"
}
puts "tol_array_end"
design -load tol_elaborated

# Blocks of the unit
if { [env_var_exists_and_non_empty TOL_BLOCKS] } {
  source [file join [file dirname $::env(SYNTH_CANONICALIZE_TCL)] blocks.tcl]
}
