# No M4 to M5 vias just inside a macro pin edge
#
# The macro's M4 obstruction starts 100 nm inside the pin edge, and the ends of its supply
# stripes lie in the free strip, 48 nm inside. The stripes are 96 nm wide, so wide-metal
# spacing (72 nm) holds around their ends. Where the channel is crowded the router drops
# M5 wires into that strip on the M5 track 48 nm inside the edge and loses them to the
# stripe ends. We block V4 from 300 nm to 48 nm inside every pin edge for the routers
# only. The via on the track at the edge keeps its cut spacing, and the final step of the
# flow deletes routing obstructions before it writes the layout.

set block [ord::get_db_block]
set unit [$block getDbUnitsPerMicron]
set cut_layer [[$block getTech] findLayer V4]
set depth [expr {round(0.300 * $unit)}]
set clearance [expr {round(0.048 * $unit)}]

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    MY {
      set x_low [expr {[$box xMax] - $depth}]
      set x_high [expr {[$box xMax] - $clearance}]
    }
    R0 {
      set x_low [expr {[$box xMin] + $clearance}]
      set x_high [expr {[$box xMin] + $depth}]
    }
    default {
      error "macro [$inst getName] has orientation [$inst getOrient], which the columns never use"
    }
  }
  odb::dbObstruction_create $block $cut_layer $x_low [$box yMin] $x_high [$box yMax]
  incr count
}
puts "V4 blocked inside the pin edges of $count macros"
