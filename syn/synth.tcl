# =============================================================================
# synth.tcl : Yosys synthesis of one design to ASAP7 cells
# =============================================================================
# Environment: SYN_TOP, SYN_FILELIST, SYN_OUT, SYN_LIBS (slow corner),
# SYN_DFF_LIB, SYN_PERIOD, SYN_SCRIPTS, SYN_ABC (area or speed).

yosys -import

set top      $::env(SYN_TOP)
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

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --unroll-limit=200000 --top $top -f $::env(SYN_FILELIST)
setattr -unset init
hierarchy -check -top $top

# =============================================================================
# RAM wrapper storage as black boxes
# =============================================================================
# Only the array inside tol_ram_1p and tol_ram_1r1w is replaced, before
# memory_dff can fold the read register into it, so the wrapper's read data
# flops stay in the netlist. Each array shape becomes its own black box cell
# (tol_mem_<depth>x<width>) with a generated Liberty view for OpenSTA.
set ram_modules {}
foreach module [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"] {
  if { [string match tol_ram_1p* $module] || [string match tol_ram_1r1w* $module] } {
    lappend ram_modules $module
  }
}

set shapes [dict create]
set mem_count 0
if { [llength $ram_modules] > 0 } {
  setattr -mod -set tol_ram_wrapper 1 tol_ram_1p* tol_ram_1r1w*
  yosys proc -noopt A:tol_ram_wrapper
  opt_clean A:tol_ram_wrapper
  memory_collect A:tol_ram_wrapper

  set ram_cells [list A:tol_ram_wrapper t:\$mem_v2 %i]
  set mems [string trim [tee -q -s result.string select -list {*}$ram_cells]]
  foreach path [split $mems "\n"] {
    set index [string first "/" $path]
    set module [string range $path 0 [expr { $index - 1 }]]
    set cell [string range $path [expr { $index + 1 }] end]
    set size [rtlil::get_param -uint $module $cell SIZE]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set abits [rtlil::get_param -uint $module $cell ABITS]
    set rd_ports [rtlil::get_param -uint $module $cell RD_PORTS]
    set wr_ports [rtlil::get_param -uint $module $cell WR_PORTS]
    if { $rd_ports != 1 || $wr_ports != 1 } {
      error "RAM wrapper $module has $rd_ports read and $wr_ports write ports"
    }
    dict set shapes "${size}:${width}:${abits}" 1
    incr mem_count
  }
  if { $mem_count != [llength $ram_modules] } {
    error "expected one array in each of [llength $ram_modules] RAM wrappers, found $mem_count"
  }
}

puts "RAM wrapper arrays: $mem_count, shapes: [dict size $shapes]"

if { [dict size $shapes] > 0 } {
  set map_file $out/mem_bb_map.v
  set stub_file $out/mem_bb_stub.v
  set lib_file $out/mem_bb.lib
  exec python3 $::env(SYN_SCRIPTS)/mem_bb.py $map_file $stub_file $lib_file \
    {*}[dict keys $shapes]
  read_verilog -lib $stub_file
  techmap -map $map_file {*}$ram_cells
  select -assert-none {*}$ram_cells
}

# =============================================================================
# Generic synthesis
# =============================================================================
# The SAT-based resource sharing pass is skipped. It did not finish on the
# 64 bank arbiters of tol_msgmem_arb, and it only saves area.
synth -flatten -noshare -top $top -run :fine \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# memories outside the wrappers, mapped to flops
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
  puts $report "memory $cell $size $width [expr { $size * $width }]"
}
puts $report "wrapper_arrays $mem_count"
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
extract_fa
techmap -map $platform/yoSys/cells_adders_R.v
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

# =============================================================================
# Reports and netlist
# =============================================================================
tee -o $out/synth_check.txt check
tee -o $out/synth_stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
