# the block's constraints, split at the unit ports as in the synthesis timing

# The units on either side of a port sit on one balanced clock tree. Before
# clock tree synthesis the ports are timed against the ideal clock. After it,
# syn/pnr/cts_repair.tcl reads this file again with port_reference naming the
# register clock pin of earliest arrival, so that each corner times the ports
# against its own clock arrival at that pin.
source $::env(PNR_BLOCK_SDC)

# A path from a unit input straight to a unit output continues in the units
# on either side, so the synthesis timing adds it up across them. It cannot
# meet both boundaries of one unit and is not timed here.
if {[llength $unit_outputs]} {
  set_false_path -from [all_inputs -no_clocks] -to $unit_outputs
}

# The ports between the link receivers and the aligner lie inside the
# ingress, which the synthesis times as one unit. The aligner's drop
# decision passes the event-ID compare, and a receiver only gates its write
# pointer and pop with it, so its boundary lies at 5.0 ns.
set drop_boundary 5.0
set drop_outputs [get_ports -quiet align_rx_drop_o*]
if {[llength $drop_outputs]} {
  set_output_delay -clock clk {*}$port_reference -max [expr {$clock_period - $drop_boundary}] $drop_outputs
}
set drop_inputs [get_ports -quiet align_rx_drop_i*]
if {[llength $drop_inputs]} {
  set_input_delay -clock clk {*}$port_reference -max $drop_boundary $drop_inputs
}

# The stub store's read data leave its SRAM macros unregistered, and the
# associator registers them after one lookup of the link status. Their
# boundary lies at 7.0 ns, after the macro's access time of about 5.4 ns at
# the slow corner.
set store_boundary 7.0
set store_outputs [get_ports -quiet store_assoc_rd_data_o*]
if {[llength $store_outputs]} {
  set_output_delay -clock clk {*}$port_reference -max [expr {$clock_period - $store_boundary}] $store_outputs
}
set store_inputs [get_ports -quiet store_assoc_rd_data_i*]
if {[llength $store_inputs]} {
  set_input_delay -clock clk {*}$port_reference -max $store_boundary $store_inputs
}
