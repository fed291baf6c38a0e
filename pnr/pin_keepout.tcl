# M6 kept free of supply stripes across each macro's pin edge, over the
# halo and 1.5 um of the macro. A pin in the row of one of the macro's M4
# straps can only be reached by a via on the M5 track of the pin edge. Under
# an M6 stripe its net then has to run along that track, past the pins
# beside it, before it can turn up to M6. The obstructions only steer the
# grid and are removed once it is built (pnr/pin_keepout_clear.tcl).

set pin_keepout_inside 1.5

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M6]
set core [$block getCoreArea]
set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $units)}]
set inside [expr {round($pin_keepout_inside * $units)}]
set ::pin_keepouts {}

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set x_low [expr {[$box xMin] - $halo}]
    set x_high [expr {[$box xMin] + $inside}]
  } else {
    set x_low [expr {[$box xMax] - $inside}]
    set x_high [expr {[$box xMax] + $halo}]
  }
  set x_low [expr {max($x_low, [$core xMin])}]
  set x_high [expr {min($x_high, [$core xMax])}]
  set y_low [expr {max([$box yMin] - $halo, [$core yMin])}]
  set y_high [expr {min([$box yMax] + $halo, [$core yMax])}]
  lappend ::pin_keepouts [odb::dbObstruction_create $block $layer $x_low $y_low $x_high $y_high]
}
