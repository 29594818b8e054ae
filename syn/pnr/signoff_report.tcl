set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    puts $channel [format "slack %s %s %.1f" $corner $check [worst_slack $delay -corner $corner]]
  }
}

# signal nets with and without wire
set routed 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
puts $channel "nets routed $routed unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}

# design rules on the final layout, fill included
set block [ord::get_db_block]
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
set category [$block findMarkerCategory DRC]
if {$category eq "NULL"} {
  puts $channel "drc unchecked"
} else {
  puts $channel "drc [$category getMarkerCount]"
}

# area and utilization of the core
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] *
                  [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller]} {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $channel [format "die %.1f %.1f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
puts $channel [format "area cells %.0f macros %.0f core %.0f" $cell_area $macro_area $core_area]
puts $channel [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
close $channel
