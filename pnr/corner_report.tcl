# Timing per corner, routing and area of the finished layout, one figure a line

proc physical_only {master} {
  return [expr {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]]}]
}

set block [ord::get_db_block]
set unit [$block getDbUnitsPerMicron]

# Cells and area without fillers and taps
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[physical_only $master]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($unit * $unit)}]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area_um2 [format %.1f $area]"
puts $report "unrouted_nets $unrouted"
foreach corner $::env(CORNERS) {
  puts $report "setup_wns_ps $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "setup_tns_ps $corner [format %.1f [total_negative_slack -max -corner $corner]]"
  puts $report "hold_wns_ps $corner [format %.1f [worst_slack -min -corner $corner]]"
  puts $report "hold_tns_ps $corner [format %.1f [total_negative_slack -min -corner $corner]]"
}
close $report
