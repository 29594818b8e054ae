# register-file array of the slice: each way is a column of its five macros, and the columns
# stand back to back in pairs, so that every pin side faces a channel of its own. The two
# outer columns have their backs on the core edges, whose M4 they block. Standard cells
# fill the four regions between the channels, two ways to a region
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) channel halo_y

# stacked macros keep a gap of eight rows, which M4 can cross
set stack_gap 2.16

# macro pins sit on every third M4 track from the macro's origin, so origins go on a
# multiple of the M4 pitch in y, and of both the M5 pitch and the site in x, but for the
# second column of a pair, which abuts the first
set grid_y 0.048
set grid_x 0.432

proc snap {value grid} {
  return [expr {round(ceil($value / $grid - 1e-6)) * $grid}]
}

proc microns {value} {
  return [expr {$value / double([[ord::get_db_block] getDbUnitsPerMicron])}]
}

# macros by way and column
set ways {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_way\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} [$inst getName] -> way column]} {
    error "slice_macros: macro [$inst getName] belongs to no way"
  }
  set macro($way,$column) $inst
  if {$way ni $ways} {
    lappend ways $way
  }
}
set ways [lsort -integer $ways]
set way_count [llength $ways]
set column_count [expr {[array size macro] / $way_count}]
if {$way_count != 8 || $column_count * $way_count != [array size macro]} {
  error "slice_macros: expected eight ways of equal size, found $way_count ways and\
    [array size macro] macros"
}

set master [$macro(0,0) getMaster]
set width [microns [$master getWidth]]
set height [microns [$master getHeight]]

set core [$block getCoreArea]
set core_lx [microns [$core xMin]]
set core_ly [microns [$core yMin]]
set core_ux [microns [$core xMax]]
set core_uy [microns [$core yMax]]

# cell regions between the channels share the width that macros and channels leave
set region [expr {($core_ux - $core_lx - $way_count * ($width + $channel)) / 4.0}]
if {$region < 2 * $channel} {
  error "slice_macros: the core leaves $region um between channels"
}
set column_height [expr {$column_count * $height + ($column_count - 1) * $stack_gap}]
set bottom [snap [expr {$core_ly + ($core_uy - $core_ly - $column_height) / 2.0}] $grid_y]
set pitch_y [expr {$height + $stack_gap}]

# left edges and orientations of the eight columns; MY puts the pins on the right
set left [snap $core_lx $grid_x]
set columns [list $left MY]
set x [expr {$left + $width + 2 * $channel + $region}]
foreach pair {1 2 3} {
  set x [snap $x $grid_x]
  lappend columns $x R0 [expr {$x + $width}] MY
  set x [expr {$x + 2 * $width + 2 * $channel + $region}]
}
set right [expr {floor(($core_ux - $width) / $grid_x + 1e-6) * $grid_x}]
lappend columns $right R0

foreach way $ways {x orient} $columns {
  for {set column 0} {$column < $column_count} {incr column} {
    set inst $macro($way,$column)
    set y [expr {$bottom + $column * $pitch_y}]
    $inst setOrient $orient
    $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
    set box [$inst getBBox]
    $inst setLocation [expr {2 * round($x * $dbu) - [$box xMin]}] \
      [expr {2 * round($y * $dbu) - [$box yMin]}]
    $inst setPlacementStatus FIRM
  }
  puts [format "slice_macros: way %d at x %.3f um, %s, %d macros from y %.3f um" \
    $way $x $orient $column_count $bottom]
}
puts [format "slice_macros: cell regions %.1f um wide, channels %.1f um" $region $channel]
