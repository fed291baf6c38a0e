# Obstructions of pnr/pin_keepout.tcl removed once the grid is built
foreach obstruction $::pin_keepouts {
  odb::dbObstruction_destroy $obstruction
}
set ::pin_keepouts {}
