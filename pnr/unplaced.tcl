# The synthesized netlist drives every asynchronous reset pin from the rst_n
# port through one unbuffered net, so recovery and removal checks before
# placement only report that net's slew. We leave them out until
# repair_design has built the reset tree, and time data pins alone.
set ::sta_recovery_removal_checks_enabled 0
