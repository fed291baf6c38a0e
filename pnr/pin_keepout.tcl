# M6 keep-out over the macro pin edges while the grid is built

set pin_keepout_inside 1.5

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M6]
set core [$block getCoreArea]
set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $units)}]
set inside [expr {round($pin_keepout_inside * $units)}]
set ::pin_keepouts {}

# A pin in the row of one of the macro's M4 straps is reached only by a via
# from the M5 track on the pin edge. Under an M6 stripe its net has to run
# along that track, past the pins beside it, before it can turn up, and the
# router leaves violations there. We cover the halo and 1.5 um of the macro
# on the pin side so that pdngen cuts its M6 stripes there, and
# pnr/pin_keepout_clear.tcl takes the obstructions away again.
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
