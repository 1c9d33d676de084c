set clock_period 12.5

# the block's clock is clk, a unit's clk_i
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports clk_i]
}
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# The link deserializers and the APB master launch from flops outside the
# block, and the serializers and the APB master capture into flops outside it.
# The outside keeps 4.0 ns of the period on each side, and its shortest path
# is 1.0 ns on the inputs and 0.5 ns on the outputs.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk -max 4.0 $data_inputs
set_input_delay -clock clk -min 1.0 $data_inputs
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# rst_ni is asynchronous and reaches only the two synchronizer flops
set_false_path -from [get_ports rst_ni]

# Nets keep the fanout that synthesis gave them, and no constraint here
# idealizes one. Before placement the timing script gives every net of more
# than 16 loads, the synchronized reset included, the delay of the buffer tree
# that placement will build.
