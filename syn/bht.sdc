set clock_period 12.5

# bht_top and every unit of it: the unit's clock input is clk_i
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports clk_i]
}
create_clock -name clk -period $clock_period $clock_port

# A layout run of one unit times the ports against the clock arrival at one
# of its register clock pins, which it names in port_reference.
if {![info exists port_reference]} {
  set port_reference {}
}
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# The link deserializers and the APB master launch from flops outside the
# block, and the serializers and the APB master capture into flops outside it.
# The outside keeps 4.0 ns of the period on each side, and its shortest path
# is 1.0 ns on the inputs and 0.5 ns on the outputs. A unit run applies the
# same delays to the unit ports that are wired to the block's pins.
set pin_input_names {
  rx_valid_i rx_ctrl_i rx_data_i
  PSEL PENABLE PWRITE PADDR PWDATA PSTRB PPROT
  psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
}
set pin_output_names {
  tx_valid_o tx_ctrl_o tx_data_o
  PREADY PRDATA PSLVERR
  pready_o prdata_o pslverr_o
}

set pin_inputs {}
set unit_inputs {}
set reset_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  regsub {\[.*} $name {} base
  if {$name eq "rst_ni"} {
    lappend reset_inputs $port
  } elseif {$base in $pin_input_names} {
    lappend pin_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set pin_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  regsub {\[.*} [get_name $port] {} base
  if {$base in $pin_output_names} {
    lappend pin_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

if {[llength $pin_inputs]} {
  set_input_delay -clock clk {*}$port_reference -max 4.0 $pin_inputs
  set_input_delay -clock clk {*}$port_reference -min 1.0 $pin_inputs
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $pin_inputs
}
if {[llength $pin_outputs]} {
  set_output_delay -clock clk {*}$port_reference -max 4.0 $pin_outputs
  set_output_delay -clock clk {*}$port_reference -min 0.5 $pin_outputs
  set_load 0.01 $pin_outputs
}

# A path between two units is split at the boundary. The sending unit must
# deliver by 3.0 ns after the clock edge, and the receiving unit has the rest
# of the period. The launching flop and the wire at the top keep 0.2 ns of
# hold margin.
set boundary 3.0
foreach port [concat $unit_inputs $unit_outputs] {
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock clk {*}$port_reference -max $boundary $port
    set_input_delay -clock clk {*}$port_reference -min 0.2 $port
    set_driving_cell -lib_cell sg13g2_buf_4 -pin X $port
  } else {
    set_output_delay -clock clk {*}$port_reference -max [expr {$clock_period - $boundary}] $port
    set_output_delay -clock clk {*}$port_reference -min 0.0 $port
    set_load 0.02 $port
  }
}

# rst_ni of bht_top and of the synchronizer is the block's asynchronous pin,
# and reaches only the synchronizer's flops. Every other unit takes the
# synchronized reset, which leaves the synchronizer by 3.0 ns like any unit
# output and is given 2.0 ns more for the block's reset tree, so it is timed
# between 0.2 and 5.0 ns after the clock edge.
if {[current_design] in {bht_top bht_reset_sync}} {
  set_false_path -from $reset_inputs
} elseif {[llength $reset_inputs]} {
  set_input_delay -clock clk {*}$port_reference -max [expr {$boundary + 2.0}] $reset_inputs
  set_input_delay -clock clk {*}$port_reference -min 0.2 $reset_inputs
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $reset_inputs
}
