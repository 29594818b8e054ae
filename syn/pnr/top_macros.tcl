# every unit at its place in the plan of top_plan.tcl
source [file join [file dirname [info script]] top_plan.tcl]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc microns {value} {
  return [expr {$value / double([[ord::get_db_block] getDbUnitsPerMicron])}]
}

# units by their names in the plan, without the escapes of the netlist
set units {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set units [string map {\\ {}} [$inst getName]] $inst
  }
}

set sizes {}
set planned {}
dict for {name master} [top_plan_masters] {
  if {![dict exists $units $name]} {
    error "top_macros: no instance $name of $master"
  }
  set inst [dict get $units $name]
  set unit_master [$inst getMaster]
  if {[$unit_master getName] ne $master} {
    error "top_macros: $name is a [$unit_master getName], not a $master"
  }
  dict set sizes $name [list [microns [$unit_master getWidth]] [microns [$unit_master getHeight]]]
  dict set planned $name $inst
}
set unplanned [lmap name [dict keys $units] {expr {[dict exists $planned $name] ? [continue] : $name}}]
if {[llength $unplanned] > 0} {
  error "top_macros: units outside the plan: $unplanned"
}

lassign [top_plan $sizes] core_size places
set core [$block getCoreArea]
set core_x [microns [$core xMin]]
set core_y [microns [$core yMin]]
if {[lindex $core_size 0] > [microns [$core dx]] + 1e-3 ||
    [lindex $core_size 1] > [microns [$core dy]] + 1e-3} {
  error "top_macros: the plan needs a core of $core_size um"
}

# A unit's pins lie on its own M4 and M5 tracks, 0.012 um past a multiple of 0.048 um from
# its origin, and must fall on the same tracks of the top level. The outline's lower left
# corner therefore goes to a multiple of 0.048 um, less the outline's size along an axis
# that the orientation mirrors, plus twice the track offset.
set pitch [expr {round(0.048 * $dbu)}]
set offset [expr {round(0.012 * $dbu)}]

proc track_snap {value size mirrored} {
  global pitch offset
  set shift [expr {$mirrored ? (2 * $offset - $size) % $pitch : 0}]
  return [expr {int(ceil(double($value - $shift) / $pitch)) * $pitch + $shift}]
}

dict for {name place} $places {
  lassign $place x y orient
  set inst [dict get $planned $name]
  set master [$inst getMaster]
  set x [track_snap [expr {round(($core_x + $x) * $dbu)}] [$master getWidth] \
    [expr {$orient in {MY R180}}]]
  set y [track_snap [expr {round(($core_y + $y) * $dbu)}] [$master getHeight] \
    [expr {$orient in {MX R180}}]]
  $inst setOrient $orient
  $inst setLocation $x $y
  set box [$inst getBBox]
  $inst setLocation [expr {2 * $x - [$box xMin]}] [expr {2 * $y - [$box yMin]}]
  $inst setPlacementStatus FIRM
  puts [format "top_macros: %s at %.3f %.3f um, %s" $name [microns $x] [microns $y] $orient]
}
