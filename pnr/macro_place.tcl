# RAM macros in columns along the left and right core edges
#
# The RAM and register-file macros carry all their signal pins on one short edge (210 on
# the 33.6 um edge of fakeregfile_128x64). Placed 2 um apart, a pin edge that faces the back
# of the next macro leaves no room for the pin wires to escape, and the router cannot
# close. We stand the macros in columns with every pin edge facing a channel or the core.

set channel 14.0
set halo 2.0
# Macro origins on the M4 pitch keep every pin row on an M4 track
set grid 0.048

set block [ord::get_db_block]
set unit [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / $unit}]
set core_ly [expr {[$core yMin] / $unit}]
set core_ux [expr {[$core xMax] / $unit}]
set core_uy [expr {[$core yMax] / $unit}]

# The pins are 24 nm squares of M4 at the macro edge, and the macro's own M4 supply
# stripes end 24 nm inside them. An M5 track that crosses a pin draws the router's access
# via onto it, and that via's M4 pad reaches the stripe end (5,077 violations in a trial
# column of twelve). We put the outer pin edge on an M5 track instead: the via there sits
# half outside the macro, and the next track inside clears the pins.
set access_layer [[$block getTech] findLayer M5]
set access_grid [$block findTrackGrid $access_layer]
lassign [$access_grid getGridPatternX 0] track_origin track_count track_step
set track_origin [expr {$track_origin / $unit}]
set track_step [expr {$track_step / $unit}]

proc track_below {x} {
  return [expr {floor(($x - $::track_origin) / $::track_step + 1e-6) * $::track_step + $::track_origin}]
}

proc track_above {x} {
  return [expr {ceil(($x - $::track_origin) / $::track_step - 1e-6) * $::track_step + $::track_origin}]
}

# Macros by name, so that the tiles of one array stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Dequeue half of a macro, or -1 for the shared arrays
proc half_of {name} {
  if {[regexp {^\\?g_half\\?\[([0-9]+)\\?\]} $name -> half]} {
    return $half
  }
  return -1
}

# In the two-lane build the arrays of half 0 stand on the left and those of half 1 on the
# right. A half's queue link logic then lies next to all four of its RAMs, where filling
# the columns in turn would split each packet link copy across the die.
set two_halves 0
foreach entry $macros {
  if {[half_of [lindex $entry 0]] > 0} {
    set two_halves 1
  }
}

proc side_of {name} {
  if {!$::two_halves} {
    return ""
  }
  switch [half_of $name] {
    0 { return left }
    1 { return right }
    default { return "" }
  }
}

# Columns fill from the left edge and the right edge in turn, except where a half asks for
# its own side. A left column turns its pin edge to the right (MY) and a right column to the
# left (R0).
set left_x $core_lx
set right_x $core_ux
set left_end $core_lx
set right_start $core_ux
set side left
set column_width 0.0
set y $core_uy
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / $unit}]
  set height [expr {[$master getHeight] / $unit}]

  # Next column when this macro no longer fits below the last one or wants the other side
  set wanted [side_of [lindex $entry 0]]
  if {$column_width == 0.0 || $y - $height < $core_ly || ($wanted ne "" && $wanted ne $side)} {
    if {$column_width > 0.0} {
      if {$side eq "left"} {
        set left_x [expr {$left_x + $column_width + $channel}]
        set side right
      } else {
        set right_x [expr {$right_x - $column_width - $channel}]
        set side left
      }
    }
    if {$wanted ne ""} {
      set side $wanted
    }
    set column_width $width
    set y $core_uy
  }
  set column_width [expr {max($column_width, $width)}]

  if {$side eq "left"} {
    set x [expr {[track_above [expr {$left_x + $width}]] - $width}]
    set orientation MY
    set left_end [expr {max($left_end, $x + $width)}]
  } else {
    set x [track_below [expr {$right_x - $width}]]
    set orientation R0
    set right_start [expr {min($right_start, $x)}]
  }
  set y [expr {floor(($y - $height) / $grid) * $grid}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
  $inst setPlacementStatus FIRM
  set y [expr {$y - $halo}]
}

if {$right_start - $left_end < 2 * $channel} {
  error "macro columns leave no room for the core"
}
