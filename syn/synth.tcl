# =============================================================================
# synth.tcl : Yosys synthesis of one design to ASAP7 cells
# =============================================================================
# Environment: SYN_TOP, SYN_NAME (name of this copy), SYN_PARAMS (-G
# overrides), SYN_BLACKBOX (units read as black boxes), SYN_FILELIST,
# SYN_OUT, SYN_LIBS (slow corner), SYN_DFF_LIB, SYN_MACRO_LIBS, SYN_PERIOD
# and SYN_ABC (area or speed).

yosys -import

set top      $::env(SYN_TOP)
set name     $::env(SYN_NAME)
set out      $::env(SYN_OUT)
set period   $::env(SYN_PERIOD)
set libs     $::env(SYN_LIBS)
set dff_lib  $::env(SYN_DFF_LIB)
set platform $::env(FLOW_HOME)/platforms/asap7
set scripts  $::env(FLOW_HOME)/scripts

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# =============================================================================
# Read cells and sources
# =============================================================================
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs

# RAM macros come in as cells with their Liberty pins, as in the layout flow
set macro_cells {}
set blackbox_args {}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
  set cell [file rootname [file tail $lib]]
  lappend macro_cells $cell
  lappend blackbox_args --blackboxed-module $cell
}

# units below this one are synthesized on their own
foreach unit $::env(SYN_BLACKBOX) {
  lappend blackbox_args --blackboxed-module $unit
}

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --unroll-limit=200000 --top $top {*}$::env(SYN_PARAMS) {*}$blackbox_args \
  -f $::env(SYN_FILELIST)
setattr -unset init
hierarchy -check -top $top

# =============================================================================
# Generic synthesis
# =============================================================================
# The SAT-based resource sharing pass is skipped. It did not finish on the
# 64 bank arbiters of tol_msgmem_arb, and it only saves area.
synth -flatten -noshare -top $top -run :fine \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Every array still inferred as a memory is listed. One above the flow's
# 4,096-bit limit is a failure in summary.py, wherever it sits.
set report [open $out/memories.txt w]
set arrays [string trim [tee -q -s result.string select -list t:\$mem_v2]]
foreach path [split $arrays "\n"] {
  if { $path eq "" } {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr { $index - 1 }]]
  set cell [string range $path [expr { $index + 1 }] end]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  puts $report "memory $module/$cell $size $width [expr { $size * $width }]"
}
puts $report "end"
close $report
memory_map
opt -full

# The generic abc -fast of the fine step is skipped, because the liberty
# abc below maps every gate again.
synth -top $top -run fine: -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

chformal -remove
delete t:\$print

# name every flop after the register it holds
yosys rename -wire -suffix _reg t:\$*ff* t:\$_*DFF*
opt -purge

# =============================================================================
# Technology mapping
# =============================================================================
# Adders are not extracted to full-adder cells, as in the layout flow with its
# empty ADDER_MAP_FILE. extract_fa ran for over 20 minutes on tol_graph.
techmap
opt -fast -purge

techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

abc -script $scripts/abc_$::env(SYN_ABC).script {*}$lib_args {*}$dont_use_args \
  -constr $out/abc.constr -D $period

splitnets
opt_clean
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
delete t:\$scopeinfo

# =============================================================================
# Reports and netlist
# =============================================================================
set macro_lib_args {}
foreach lib $::env(SYN_MACRO_LIBS) {
  lappend macro_lib_args -liberty $lib
}
if { $name ne $top } {
  yosys rename $top $name
}
tee -o $out/synth_check.txt check
tee -o $out/synth_stat.txt stat -top $name {*}$lib_args {*}$macro_lib_args
check -assert -mapped

write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
