# The ports are timed against the clock arrival at the register clock pin
# that the clock reaches first at the slow corner, as the flops beyond the
# ports would see it. The pin's own arrival at each corner then serves that
# corner, for setup and for hold.
set_propagated_clock [get_clocks clk]
set port_pin {}
set port_arrival {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$port_pin eq {} || $arrival < $port_arrival} {
    set port_pin $pin
    set port_arrival $arrival
  }
}
if {$port_pin ne {}} {
  set port_reference [list -reference_pin $port_pin]
  source $::env(PNR_SDC)
  set_propagated_clock [get_clocks clk]
  puts "port reference pin [get_full_name $port_pin]"
}
report_clock_latency -clock clk -digits 3

# The stock repair after clock tree synthesis stops once it has added buffers
# for a fifth of the instances. A small unit with wide inputs can need more
# hold buffers than that, so the repair runs here without that limit.
repair_timing_helper -max_buffer_percent 100

set result [catch {detailed_placement} message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $message"
}
check_placement -verbose
