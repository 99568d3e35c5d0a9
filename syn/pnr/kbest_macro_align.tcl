# ============================================================================
# kbest_macro_align.tcl : Macro pin columns of the K-best lane off the tracks
# ============================================================================

# The router left about 4,500 violations on M4, the worst places on the pin
# columns of the register file macros, as macro_array.tcl describes for
# pins under M5 tracks. Each macro that the flow placed is moved by at most
# half a strap pitch across and a few rows up or down, so that its pin
# column lies midway between two strap pairs, each pin midway between two
# M5 tracks, and its lowest pin on an M4 track.
set strap_centre   0.396
set strap_pitch    5.4
set most_rows      24

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set strap_step [expr {round($strap_pitch * $dbu)}]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]

set m4_grid [$block findTrackGrid [$tech findLayer M4]]
set m5_grid [$block findTrackGrid [$tech findLayer M5]]
lassign [lrange [$m5_grid getGridX] 0 1] m5_origin m5_next
lassign [lrange [$m4_grid getGridY] 0 1] m4_origin m4_next
set m5_pitch [expr {$m5_next - $m5_origin}]
set m4_pitch [expr {$m4_next - $m4_origin}]

# Pin column between strap pairs, each pin between M5 tracks
proc aligned_column {pin_centre core strap_centre strap_pitch strap_step dbu m5_origin m5_pitch} {
  set first [expr {[$core xMin] + round(($strap_centre + $strap_pitch / 2) * $dbu)}]
  set column [expr {$first + round(double($pin_centre - $first) / $strap_step) * $strap_step}]
  set offset [expr {$column - $m5_origin - $m5_pitch / 2}]
  return [expr {$column - $offset + round(double($offset) / $m5_pitch) * $m5_pitch}]
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Placed signal pins
  set pin_left  {}
  set pin_right {}
  set pin_low   {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$pin_left eq "" || [$box xMin] < $pin_left} {
      set pin_left [$box xMin]
    }
    if {$pin_right eq "" || [$box xMax] > $pin_right} {
      set pin_right [$box xMax]
    }
    if {$pin_low eq "" || [$box yMin] < [lindex $pin_low 0]} {
      set pin_low [list [$box yMin] [$box yMax]]
    }
  }
  set box    [$inst getBBox]
  set x      [$box xMin]
  set y      [$box yMin]
  set width  [expr {[$box xMax] - [$box xMin]}]
  set height [expr {[$box yMax] - [$box yMin]}]
  set pin_centre [expr {($pin_left + $pin_right) / 2}]
  set pin_middle [expr {([lindex $pin_low 0] + [lindex $pin_low 1]) / 2 - $y}]

  # Across, one strap step inwards where the core edge is passed
  set x_new [expr {$x + [aligned_column $pin_centre $core $strap_centre $strap_pitch \
    $strap_step $dbu $m5_origin $m5_pitch] - $pin_centre}]
  if {$x_new < [$core xMin]} {
    incr x_new $strap_step
  } elseif {$x_new + $width > [$core xMax]} {
    incr x_new -$strap_step
  }

  # Up, the nearest row boundary with the lowest pin on an M4 track
  set row [expr {round(double($y - [$core yMin]) / $row_height)}]
  set y_new {}
  for {set step 0} {$step <= $most_rows && $y_new eq ""} {incr step} {
    foreach candidate [list [expr {$row - $step}] [expr {$row + $step}]] {
      set y_try [expr {[$core yMin] + $candidate * $row_height}]
      if {$y_try < [$core yMin] || $y_try + $height > [$core yMax]} {
        continue
      }
      if {($y_try + $pin_middle - $m4_origin) % $m4_pitch == 0} {
        set y_new $y_try
        break
      }
    }
  }
  if {$y_new eq ""} {
    error "no row within $most_rows rows puts the pins of [$inst getName] on M4 tracks"
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -exact -orientation [$inst getOrient] \
    -location [list [expr {double($x_new) / $dbu}] [expr {double($y_new) / $dbu}]]
  $inst setPlacementStatus $status
  incr moved
}
puts "Aligned the pin columns of $moved macros"
