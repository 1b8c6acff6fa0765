# =============================================================================
# blocks.tcl : check and clear the parameters of block instances
# =============================================================================
# Sourced by arrays.tcl when TOL_BLOCKS names the unit's blocks. Each block
# was laid out at its default parameters, so a default instance of it is
# elaborated on its own, and every instance in the unit must carry exactly
# the same parameters, derived ones included. They are then removed from the
# instances, because the flow's timer refuses parameters on an instance of
# a Liberty cell (STA-0171).

proc tol_block_params { selection } {
  set cells {}
  set name ""
  foreach line [split [tee -q -s result.string dump $selection] "\n"] {
    if { [regexp {^\s*cell\s+\S+\s+(\S+)\s*$} $line -> name] } {
      dict set cells $name {}
    } elseif { $name ne "" && [regexp {^\s*parameter\s+\\(\S+)\s+(.*?)\s*$} $line -> key value] } {
      dict set cells $name $key $value
    }
  }
  return $cells
}

set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions \
  {*}[env_var_or_empty SYNTH_SLANG_ARGS] {*}$::env(VERILOG_FILES)]

foreach block $::env(TOL_BLOCKS) {
  # Default instance
  set wrapper $::env(OBJECTS_DIR)/tol_default_$block.sv
  set file [open $wrapper w]
  puts $file "module tol_default_$block;\n  $block u_default ();\nendmodule"
  close $file
  design -push
  foreach lib [env_var_or_empty ADDITIONAL_LIBS] {
    read_liberty -overwrite -setattr liberty_cell -lib $lib
  }
  set macros [lmap cell [get_liberty_cell_names] { list --blackboxed-module $cell }]
  read_slang --top tol_default_$block --blackboxed-module $block {*}[concat {*}$macros] \
    {*}$slang_args $wrapper
  set defaults [dict get [tol_block_params t:$block] {\u_default}]
  design -pop

  # Instances in the unit
  set instances [tol_block_params t:$block]
  if { [dict size $instances] == 0 } {
    error "blocks: no instance of $block in $::env(DESIGN_NAME)"
  }
  dict for {instance params} $instances {
    if { $params ne $defaults } {
      error "blocks: $instance carries $params, but $block was laid out with $defaults"
    }
  }
  foreach key [dict keys $defaults] {
    setparam -unset $key t:$block
  }
  puts "tol_block $block instances [dict size $instances] parameters [dict size $defaults]"
}
