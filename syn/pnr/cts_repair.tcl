# The port clock takes the earliest clock arrival at the unit's own
# registers and macros, at the slow corner for setup and at the fast corner
# for hold, as the flops beyond the ports would see it.
set_propagated_clock [get_clocks clk]
set arrival_late {}
set arrival_early {}
foreach pin [all_registers -clock_pins] {
  lappend arrival_late [get_property $pin arrival_max_rise]
  lappend arrival_early [get_property $pin arrival_min_rise]
}
if {[llength $arrival_late]} {
  set_clock_latency -source -max [tcl::mathfunc::min {*}$arrival_late] [get_clocks clk_port]
  set_clock_latency -source -min [tcl::mathfunc::min {*}$arrival_early] [get_clocks clk_port]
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
