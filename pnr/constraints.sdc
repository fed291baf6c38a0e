# Core clock and port delays for layout, in picoseconds (ASAP7 units)

set clock_period 3000
set clock_port clk

# Port delays as shares of the period. A unit's neighbour launches or
# captures each port from a register of the same clock, so the maximum is
# the neighbour's share of the path and the minimum is its fastest clock to
# output or hold time.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min [expr {0.0 * $clock_period}]
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min [expr {0.0 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port delays count from a virtual clock that stands for the neighbours'
# registers. Once the clock tree is built, the router gives it the arrival
# of this unit's own tree as source latency, so that a neighbour is taken to
# sit behind a tree like ours. Against the ideal port clock a 300 ps tree
# turned every input into a hold miss of that size.
create_clock -name clk_ports -period $clock_period

# Every input but the clock, reset included
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_ports -max $input_delay_max $data_inputs
set_input_delay -clock clk_ports -min $input_delay_min $data_inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]
