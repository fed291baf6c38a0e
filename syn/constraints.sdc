# Timing constraints of the core clock, in picoseconds (ASAP7 units)

set clock_period 3000
set clock_port clk

# Port delays as shares of the period. Each unit keeps 45 % of it for an
# input-to-register or register-to-output path, and the route between units
# and the skew take the 10 % left over.
set input_delay_max [expr {0.55 * $clock_period}]
set input_delay_min 0
set output_delay_max [expr {0.55 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Every other input, reset included. The reset is released through the
# reset synchronizer on clk, so at any unit boundary it is a register output
# like the rest, and we time it as data rather than cut it.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
