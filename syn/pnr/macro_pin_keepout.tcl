# the register files' M4 obstruction starts 0.1 um inside the pin edge, and a via dropped on
# a pin leaves its M4 enclosure too close to it, which the router cannot repair. An M5
# blockage over the pins and that gap makes every pin leave on M4 into its channel and
# climb to M5 there
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M5]
set depth [expr {round(0.1 * $dbu)}]

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pins_lx ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$pins_lx eq ""} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] pins_lx pins_ly pins_ux pins_uy
    } else {
      set pins_lx [expr {min($pins_lx, [$box xMin])}]
      set pins_ly [expr {min($pins_ly, [$box yMin])}]
      set pins_ux [expr {max($pins_ux, [$box xMax])}]
      set pins_uy [expr {max($pins_uy, [$box yMax])}]
    }
  }
  if {$pins_lx eq ""} {
    continue
  }

  set macro [$inst getBBox]
  if {$pins_lx == [$macro xMin]} {
    set pins_ux [expr {$pins_lx + $depth}]
  } elseif {$pins_ux == [$macro xMax]} {
    set pins_lx [expr {$pins_ux - $depth}]
  } else {
    error "macro_pin_keepout: the pins of [$inst getName] are on no vertical edge"
  }
  odb::dbObstruction_create $block $layer $pins_lx $pins_ly $pins_ux $pins_uy
  incr count
}
puts "macro_pin_keepout: M5 blockages over the pins of $count macros"
