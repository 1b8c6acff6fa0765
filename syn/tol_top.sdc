# =============================================================================
# tol_top.sdc : Toliman-BP clock and port constraints, ASAP7 (ps)
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clock_period 2604

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Port budgets
# =============================================================================
# Every port is synchronous to the rising edge of i_clk. The surrounding
# logic is given 30 % of the period on each side of the block. The minimum
# input delay is an external clock-to-output of 40 ps, and the minimum
# output delay of -20 ps asks for 20 ps of hold at the receiving flop.
set input_delay_max  [expr { 0.30 * $clock_period }]
set input_delay_min  40
set output_delay_max [expr { 0.30 * $clock_period }]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]

# =============================================================================
# Reference clock pin
# =============================================================================
# The port delays are taken from the clock pin of one of the design's own
# flops, the first by name, so after clock tree synthesis they move with the
# insertion delay that the flops behind the ports see. Taken from the ideal
# edge, every registered port of a unit missed hold by the whole insertion
# delay and was padded with delay buffers that the assembled tol_top would
# not need. With an ideal clock the pin is at the edge, so nothing changes
# before clock tree synthesis. Macros are left out because they are placed
# apart and see a different insertion delay. A design without a flop keeps
# the clock edge.
proc tol_reference_pin {} {
  set best      {}
  set best_name {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if { ![string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
      continue
    }
    set name [get_full_name $pin]
    if { $best_name eq "" || [string compare $name $best_name] < 0 } {
      set best      $pin
      set best_name $name
    }
  }
  return $best
}

set reference_pin  [tol_reference_pin]
set reference_args {}
if { $reference_pin ne "" } {
  set reference_args [list -reference_pin $reference_pin]
}

set_input_delay  -clock core_clk -max $input_delay_max  {*}$reference_args $data_inputs
set_input_delay  -clock core_clk -min $input_delay_min  {*}$reference_args $data_inputs
set_output_delay -clock core_clk -max $output_delay_max {*}$reference_args [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min {*}$reference_args [all_outputs]

# =============================================================================
# Drive and load
# =============================================================================
# A unit written out as a timing model is read with ::tol_model_ports set
# to 1. Its inputs then get a 10 ps edge and no driving cell, because in the
# parent the driver's delay into the model's pins is timed on the parent's
# own net and would otherwise be counted twice.
if { [info exists ::tol_model_ports] && $::tol_model_ports } {
  set_input_transition 10 $data_inputs
} else {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
}
set_load 3.898 [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================
# None. i_rst_n is a synchronous reset and is timed as a data input.
