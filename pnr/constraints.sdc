# Core clock and port delays for layout, in picoseconds (ASAP7 units)

set clock_period 3000
set clock_port clk

# Port delays as shares of the period, from the ideal clock edge. The
# maximum is the neighbour's share of the path. A minimum of 0 takes the
# neighbour's register to switch at the ideal edge, ahead of this unit's own
# tree, so hold repair pads each input by about the tree's insertion delay.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min [expr {0.0 * $clock_period}]
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min [expr {0.0 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Every input but the clock, reset included
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
