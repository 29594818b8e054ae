# one clock for the cluster, the mesh links and both AXI ports; ASAP7 times are in picoseconds
set clock_period 2500
set io_max [expr {$clock_period * 0.3}]
set io_min [expr {$clock_period * 0.05}]

# Only the cluster's i_rst_n port is left untimed (the cluster is the one module with the
# AXI4-Lite port). It reaches the first register of the reset pipeline alone, and the leaves
# are timed like any other register. A unit built on its own takes its i_rst_n from a leaf, so
# there it is an ordinary input, as is i_axi_rst_n everywhere
set reset_ports {}
if {[llength [get_ports -quiet i_lite_awvalid]] > 0} {
  lappend reset_ports i_rst_n
}

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# the ports are timed against a virtual copy of the clock, whose source latency the router
# sets to the arrival of the built tree at the registers. Against core_clk at the port, every
# input path would miss hold by the insertion delay once the tree is built
create_clock -name io_clk -period $clock_period
set_clock_uncertainty 50 [get_clocks {core_clk io_clk}]

set data_inputs {}
foreach port [all_inputs] {
  set name [get_property $port name]
  if {$name ne "i_clk" && [lsearch -exact $reset_ports $name] < 0} {
    lappend data_inputs $port
  }
}

set_input_delay -clock io_clk -max $io_max $data_inputs
set_input_delay -clock io_clk -min $io_min $data_inputs
set_output_delay -clock io_clk -max $io_max [all_outputs]
set_output_delay -clock io_clk -min $io_min [all_outputs]

# The die's reset comes from outside the cluster's clock tree and is held for many cycles.
# When it arrives only decides which cycle the first register takes it in, and every leaf
# follows that register, so every flop of the cluster still leaves reset in the same cycle
if {[llength $reset_ports] > 0} {
  set_input_delay -clock io_clk -max $io_max [get_ports $reset_ports]
  set_input_delay -clock io_clk -min $io_min [get_ports $reset_ports]
  set_false_path -from [get_ports $reset_ports]
}

set_load 5 [all_outputs]
