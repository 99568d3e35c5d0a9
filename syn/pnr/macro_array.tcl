# ============================================================================
# macro_array.tcl : RAM macros of a unit in an aligned array
# ============================================================================

# Array pitch in microns. The across pitch is four steps of the M5 supply
# straps, so every pin column sees the same straps.
set across_pitch   21.6
set up_pitch       38.88
set orientation    R0

# M5 supply straps of the platform grid, centre of a pair from the core edge
set strap_centre   0.396
set strap_pitch    5.4

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

proc to_dbu {microns dbu} {
  return [expr {round($microns * $dbu)}]
}

# Macros by row and column
set slots   {}
set rows    0
set columns 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> row column]} {
    error "macro $name is not part of a row and column array"
  }
  dict set slots $row,$column $inst
  set rows    [expr {max($rows, $row + 1)}]
  set columns [expr {max($columns, $column + 1)}]
  set master  [$inst getMaster]
}
if {[dict size $slots] != $rows * $columns} {
  error "[dict size $slots] macros do not fill $rows rows of $columns columns"
}

# Rows are stacked up the core where they fit. Where they do not, each row
# is laid across the core and its columns go up it, which keeps both
# pitches and so the alignment below.
proc array_size {across up master across_pitch up_pitch dbu} {
  set width  [expr {[to_dbu [expr {($across - 1) * $across_pitch}] $dbu] + [$master getWidth]}]
  set height [expr {[to_dbu [expr {($up - 1) * $up_pitch}] $dbu] + [$master getHeight]}]
  return [list $width $height]
}

set rows_across 0
lassign [array_size $columns $rows $master $across_pitch $up_pitch $dbu] width height
if {$width > [$core dx] || $height > [$core dy]} {
  set rows_across 1
  lassign [array_size $rows $columns $master $across_pitch $up_pitch $dbu] width height
}
if {$width > [$core dx] || $height > [$core dy]} {
  error "macro array of [expr {double($width) / $dbu}] by [expr {double($height) / $dbu}] um exceeds the core"
}

# Pin column of the master, as placed in R0
set pin_left  [$master getWidth]
set pin_right 0
set pin_low   [$master getHeight]
set pin_top   0
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] ne "SIGNAL"} {
    continue
  }
  set box [$mterm getBBox]
  set pin_left  [expr {min($pin_left, [$box xMin])}]
  set pin_right [expr {max($pin_right, [$box xMax])}]
  if {[$box yMin] < $pin_low} {
    set pin_low [$box yMin]
    set pin_top [$box yMax]
  }
}
set pin_centre [expr {($pin_left + $pin_right) / 2}]
set pin_middle [expr {($pin_low + $pin_top) / 2}]

# Track grids of the pin layer and the layer above it
set m4_grid [$block findTrackGrid [$tech findLayer M4]]
set m5_grid [$block findTrackGrid [$tech findLayer M5]]
lassign [lrange [$m5_grid getGridX] 0 1] m5_origin m5_next
lassign [lrange [$m4_grid getGridY] 0 1] m4_origin m4_next
set m5_pitch [expr {$m5_next - $m5_origin}]
set m4_pitch [expr {$m4_next - $m4_origin}]

# Array centred in the core
set x_aim [expr {[$core xMin] + ([$core dx] - $width) / 2}]
set y_aim [expr {[$core yMin] + ([$core dy] - $height) / 2}]

# The pin column goes midway between two strap pairs, and each pin midway
# between two M5 tracks. With a track over a pin the router drops a via onto
# it and pads its M4 end for minimum area into the macro, too near the
# macro's own supply rails, which stop 24 nm inside the pins.
set strap_step [to_dbu $strap_pitch $dbu]
set x_left [expr {[$core xMin] + [to_dbu [expr {$strap_centre + $strap_pitch / 2}] $dbu] - $pin_centre}]
set x_left [expr {$x_left + round(double($x_aim - $x_left) / $strap_step) * $strap_step}]
set x_pin  [expr {$x_left + $pin_centre - $m5_origin - $m5_pitch / 2}]
set x_left [expr {$x_left - $x_pin + round(double($x_pin) / $m5_pitch) * $m5_pitch}]

# Bottom edge on a row boundary, with every pin on an M4 track
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set y_low [expr {[$core yMin] + round(double($y_aim - [$core yMin]) / $row_height) * $row_height}]
while {($y_low + $pin_middle - $m4_origin) % $m4_pitch != 0} {
  incr y_low $row_height
}

# Every macro keeps the alignment of the first
foreach {pitch step} [list $across_pitch $m5_pitch $across_pitch $strap_step \
                           $up_pitch $m4_pitch $up_pitch $row_height] {
  if {[to_dbu $pitch $dbu] % $step != 0} {
    error "macro pitch $pitch um is no multiple of [expr {double($step) / $dbu}] um"
  }
}

# Placement
for {set row 0} {$row < $rows} {incr row} {
  for {set column 0} {$column < $columns} {incr column} {
    if {$rows_across} {
      lassign [list $row $column] across up
    } else {
      lassign [list $column $row] across up
    }
    set inst [dict get $slots $row,$column]
    set x [expr {$x_left + [to_dbu [expr {$across * $across_pitch}] $dbu]}]
    set y [expr {$y_low + [to_dbu [expr {$up * $up_pitch}] $dbu]}]
    place_macro -macro_name [$inst getName] -exact -orientation $orientation \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  }
}
