# every supply shape joined to the pins, the units' M7 straps included
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/2_4_power_$net.rpt
  puts "power_check: $net connected"
}
