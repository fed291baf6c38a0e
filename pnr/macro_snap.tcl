# The macros' signal pins are M4 squares on the block's edge, 0.048 um from
# its supply straps. A wire that ends inside such a pin comes within the
# corner spacing of the strap, so we move each macro by less than a track
# until the edge that carries its pins lies on a vertical M5 track, and
# wires end at the pin's outer edge.

set block [ord::get_db_block]
set tech_layer [[ord::get_db_tech] findLayer M5]
set track_grid [$block findTrackGrid $tech_layer]
set track_origin [lindex [$track_grid getGridX] 0]
set track_pitch [expr {[lindex [$track_grid getGridX] 1] - $track_origin}]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set edge [$box xMin]
  } else {
    set edge [$box xMax]
  }
  set shift [expr {($track_origin - $edge) % $track_pitch}]
  if {$shift > $track_pitch / 2} {
    set shift [expr {$shift - $track_pitch}]
  }
  if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift > 0 ? $shift - $track_pitch : $shift + $track_pitch}]
  }
  set status [$inst getPlacementStatus]
  set location [$inst getLocation]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + $shift}] [lindex $location 1]
  $inst setPlacementStatus $status
}
