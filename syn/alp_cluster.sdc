# one clock for the cluster, the mesh links and both AXI ports; ASAP7 times are in picoseconds
set clock_period 2500
set io_max [expr {$clock_period * 0.3}]
set io_min [expr {$clock_period * 0.05}]

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# the ports are timed against a virtual copy of the clock, whose source latency the router
# sets to the arrival of the built tree at the registers. Against core_clk at the port, every
# input path would miss hold by the insertion delay once the tree is built
create_clock -name io_clk -period $clock_period
set_clock_uncertainty 50 [get_clocks {core_clk io_clk}]

# both resets are synchronous inputs and take the budget of every other input
set data_inputs {}
foreach port [all_inputs] {
  if {[get_property $port name] ne "i_clk"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock io_clk -max $io_max $data_inputs
set_input_delay -clock io_clk -min $io_min $data_inputs
set_output_delay -clock io_clk -max $io_max [all_outputs]
set_output_delay -clock io_clk -min $io_min [all_outputs]

set_load 5 [all_outputs]
