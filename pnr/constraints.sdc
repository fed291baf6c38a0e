# Core clock and port delays for layout, in picoseconds (ASAP7 units)

set clock_period 3000
set clock_port clk

# Setup budget, from the ideal clock edge. An input-to-register or
# register-to-output path gets 45 % of the period, so that a path from a
# register of one unit to a register of the next leaves 10 % for the route
# between the units and the skew. A path straight through a unit cannot fit,
# so every such path must be registered.
set input_delay_max [expr {0.55 * $clock_period}]
set output_delay_max [expr {0.55 * $clock_period}]

# Hold budget. In tnv_top a port faces a register of the neighbouring unit,
# and that register is clocked through a tree about as deep as this unit's
# own. We take the neighbour's tree to be ours, by timing the minimum
# delays from the clock pin of one of our own registers at each corner.
# An input then changes no earlier than the fastest flop's clock-to-Q at
# BC (31 ps) after that pin, and an output must hold for the slowest flop's
# hold time at WC (19 ps) after it.
set input_delay_min 30
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports $clock_port]

# The first flop by name stands for the tree, so every stage that writes
# the constraints back names the same pin.
set flops [dict create]
foreach cell [get_cells -hierarchical -filter "ref_name =~ DFF*" *] {
  dict set flops [get_full_name $cell] $cell
}
if {[dict size $flops] == 0} {
  error "constraints: no flop to time the port minimum delays from"
}
set tree_cell [dict get $flops [lindex [lsort [dict keys $flops]] 0]]
set tree_pin [get_pins -of_objects $tree_cell -filter "is_register_clock"]

# Every input but the clock, reset included
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min -reference_pin $tree_pin -add_delay $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min -reference_pin $tree_pin -add_delay [all_outputs]
