# Paths from an input straight to an output of a synthesized unit, for sta
# with TOP, NETLIST, SDC and LIBS (Liberty files) in the environment

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set paths [find_timing_paths -from $inputs -to $outputs -path_delay max \
  -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]

set count 0
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "through %s -> %s, slack %.1f" $start $end [sta::time_sta_ui [$path slack]]]
  incr count
}
puts "outputs reached straight from an input: $count"
if {$count > 0} {
  exit 1
}
