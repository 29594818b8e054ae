set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)
set report_file $reports/6_signoff.rpt
set channel [open $report_file w]
set block [ord::get_db_block]

# a count of -1 means that the warnings of check_setup were not understood
proc signoff_setup_warnings {kind file} {
  check_setup -verbose -$kind > $file
  set count 0
  set names {}
  set warnings [open $file]
  foreach line [split [read $warnings] "\n"] {
    if {[regexp {^Warning: There (?:is|are) (\d+) } $line -> number]} {
      incr count $number
    } elseif {[regexp {^\s+(\S+)} $line -> name]} {
      lappend names $name
    } elseif {[string trim $line] ne ""} {
      set count -1
      break
    }
  }
  close $warnings
  return [list $count $names]
}

proc signoff_count {count} {
  expr {$count < 0 ? "unchecked" : $count}
}

# worst slack per corner; with no path timed the timer returns its infinity
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set slack [worst_slack $delay -corner $corner]
    if {[string is double -strict $slack] && abs($slack) < 1e9} {
      puts $channel [format "slack %s %s %.1f" $corner $check $slack]
    } else {
      puts $channel "slack $corner $check none"
    }
  }
}

# clocks, with the port that each is defined on
foreach clock [all_clocks] {
  set name [get_property $clock name]
  set period [get_property $clock period]
  set sources [get_property $clock sources]
  if {[llength $sources] == 0} {
    puts $channel [format "clock %s virtual period %.1f" $name $period]
  }
  foreach source $sources {
    puts $channel [format "clock %s source %s period %.1f" $name [get_full_name $source] $period]
  }
}

# ports without a min or a max delay
foreach {direction kind ports} [list \
    inputs no_input_delay [all_inputs -no_clocks] \
    outputs no_output_delay [all_outputs]] {
  lassign [signoff_setup_warnings $kind $reports/6_setup_$kind.rpt] count names
  puts $channel "ports $direction [llength $ports] undelayed [signoff_count $count]"
  foreach name [lrange $names 0 19] {
    puts $channel "undelayed $direction $name"
  }
}

# registers without a clock, endpoints without a required time, loops
lassign [signoff_setup_warnings no_clock $reports/6_setup_no_clock.rpt] count names
puts $channel "registers [llength [all_registers]] unclocked [signoff_count $count]"
foreach name [lrange $names 0 19] {
  puts $channel "unclocked $name"
}
lassign [signoff_setup_warnings unconstrained_endpoints \
  $reports/6_setup_unconstrained_endpoints.rpt] count names
puts $channel "endpoints unconstrained [signoff_count $count]"
foreach name [lrange $names 0 19] {
  puts $channel "unconstrained $name"
}
lassign [signoff_setup_warnings loops $reports/6_setup_loops.rpt] count names
puts $channel "loops [signoff_count $count]"

# parasitics: extracted only if this step wrote the SPEF after the final database
set spef $results/6_final.spef
if {[file exists $spef] && [file mtime $spef] >= [file mtime $results/6_final.odb]} {
  puts $channel "parasitics extracted"
} else {
  puts $channel "parasitics estimated"
}

# signal nets with and without wire
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] ne "NULL" || ([$net isSpecial] && [llength [$net getSWires]] > 0)} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $channel "nets routed $routed unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}

# supply grid, one check per supply net
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type ni {POWER GROUND}} {
    continue
  }
  set name [$net getName]
  set error_file $reports/6_supply_$name.rpt
  file delete $error_file
  set failed [catch {check_power_grid -net $name -error_file $error_file}]
  set faults [dict create shapes 0 instances 0 other 0]
  if {[file exists $error_file]} {
    set errors [open $error_file]
    foreach line [split [read $errors] "\n"] {
      if {[regexp {^violation type: Unconnected shape} $line]} {
        dict incr faults shapes
      } elseif {[regexp {^violation type: Unconnected instance} $line]} {
        dict incr faults instances
      } elseif {[regexp {^violation type:} $line]} {
        dict incr faults other
      }
    }
    close $errors
  }
  set type [string tolower $type]
  if {$failed && [dict get $faults shapes] + [dict get $faults instances] + [dict get $faults other] == 0} {
    puts $channel "supply $name $type unchecked"
  } else {
    puts $channel [format "supply %s %s shapes %d instances %d other %d" $name $type \
      [dict get $faults shapes] [dict get $faults instances] [dict get $faults other]]
  }
}

# supply pins of every instance, hard blocks included, that are on no supply net
set supply_terms [dict create]
set expected 0
set unpowered {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_name [$master getName]
  if {![dict exists $supply_terms $master_name]} {
    set terms {}
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        lappend terms [$mterm getName]
      }
    }
    dict set supply_terms $master_name $terms
  }
  foreach term [dict get $supply_terms $master_name] {
    incr expected
    set net [[$inst findITerm $term] getNet]
    if {$net eq "NULL" || [$net getSigType] ni {POWER GROUND}} {
      lappend unpowered [$inst getName]/$term
    }
  }
}
puts $channel "supply pins $expected unconnected [llength $unpowered]"
foreach name [lrange $unpowered 0 19] {
  puts $channel "unpowered $name"
}

# design rules on the final layout, fill included; the database may hold the router's
# markers already, so they are dropped to avoid counting those if the check does not run
set category [$block findMarkerCategory DRC]
if {$category ne "NULL"} {
  odb::dbMarkerCategory_destroy $category
}
if {[catch {drt::check_drc -output_file $reports/6_drc.rpt} message]} {
  puts "signoff: design-rule check failed: $message"
}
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
