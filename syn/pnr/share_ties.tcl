# the tie repair gives each tied macro pin a tie cell and a net of its own, which puts one
# wire a pin into the channel beside the pins. The write-mask pins of each macro share one
# tie cell instead, so that a macro's mask takes one net across its channel
set block [ord::get_db_block]
lassign $::env(TIEHI_CELL_AND_PORT) tie_cell tie_port

proc tie_driver {net cell port} {
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    if {[[$inst getMaster] getName] eq $cell && [[$iterm getMTerm] getName] eq $port} {
      return $inst
    }
  }
  return ""
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

set shared 0
set removed 0
foreach inst $macros {
  set shared_net ""
  foreach iterm [$inst getITerms] {
    if {![string match {wmask_in*} [[$iterm getMTerm] getName]]} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL" || $net eq $shared_net} {
      continue
    }
    set driver [tie_driver $net $tie_cell $tie_port]
    if {$driver eq ""} {
      continue
    }
    if {$shared_net eq ""} {
      set shared_net $net
      set shared_tie $driver
      continue
    }
    $iterm disconnect
    $iterm connect $shared_net
    if {[llength [$net getITerms]] == 1 && [llength [$net getBTerms]] == 0} {
      odb::dbInst_destroy $driver
      odb::dbNet_destroy $net
      incr removed
    }
  }

  # the repair steps would otherwise split the shared net again
  if {$shared_net ne ""} {
    $shared_net setDoNotTouch 1
    $shared_tie setDoNotTouch 1
    incr shared
  }
}
puts "share_ties: $shared macros with one mask tie cell each, $removed tie cells removed"
