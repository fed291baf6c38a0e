# Figures of the routed design, one "key value" line each, for the report check

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# Worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    # One path per path group, so the worst is the least of them
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [$path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $signoff "slack_${kind}_$corner none"
    } else {
      puts $signoff [format "slack_${kind}_%s %.2f" $corner [sta::time_sta_ui $worst]]
    }
  }
}

# Nets with two or more pins and no routed wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "nets_unrouted $unrouted"

# Cells, macros and area, physical-only cells left out
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {[$master isFiller] || [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $signoff "cells $cells"
puts $signoff "macros $macros"
puts $signoff [format "cell_area %.1f" $area]
puts $signoff [format "die_area %.1f" $die_area]

close $signoff
