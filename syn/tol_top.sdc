# =============================================================================
# tol_top.sdc : Toliman-BP clock and port constraints, ASAP7 (ps)
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clock_period 2604

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Ports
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

set_input_delay  -clock core_clk -max $input_delay_max  $data_inputs
set_input_delay  -clock core_clk -min $input_delay_min  $data_inputs
set_output_delay -clock core_clk -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================
# None. i_rst_n is a synchronous reset and is timed as a data input.
