# setup and hold timing of one synthesized unit at the slow corner
set unit $::env(SYNTH_UNIT)
set out_dir $::env(SYNTH_DIR)
set pdk_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

read_lef $pdk_libs/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk_libs/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef $::env(SRAM_LEF) {
  read_lef $lef
}
read_liberty $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIB_SLOW) {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $unit
read_sdc $::env(SDC_FILE)

# Nets have no placement, so they take the wire load of the cell library.
# The stock resizer buffers every net past the library's fanout, slew and
# load limits, as the layout flow does after placement, so that no net is
# timed with a slew no layout would have.
repair_design -pre_placement

# one line: the label, then the slack, start and end of the path, or none
proc report_path {report label path_end} {
  if {$path_end eq ""} {
    puts $report "$label none"
  } else {
    puts $report "$label [format %.3f [get_property $path_end slack]]\
      [get_full_name [get_property $path_end startpoint]]\
      [get_full_name [get_property $path_end endpoint]]"
  }
}

set report [open $out_dir/timing.txt w]

# ports wired to the block's pins, as in the sdc
set pin_ports {^(rx_(valid|ctrl|data)_i|tx_(valid|ctrl|data)_o|p[a-z]+_[io])(\[|$)}
set unit_outputs [lsearch -all -inline -not -regexp [lmap port [all_outputs] {get_full_name $port}] $pin_ports]

# each unit output by where its worst path starts, and the cells on the way
set registered 0
set logic 0
set through 0
set through_worst 0.0
set untimed 0
foreach port $unit_outputs {
  set path_end [lindex [find_timing_paths -to [get_ports $port] -path_delay max] 0]
  if {$path_end eq ""} {
    incr untimed
    continue
  }
  set start [get_property $path_end startpoint]
  set depth [llength [lsearch -all [lmap pin [[$path_end path] pins] \
    {get_property $pin direction}] output]]
  if {[$start is_top_level_port]} {
    incr through
    set input_delay [expr {[get_full_name $start] eq "rst_ni" ? 5.0
      : [regexp $pin_ports [get_full_name $start]] ? 4.0 : 3.0}]
    set delay [expr {[$path_end data_arrival_time] * 1e9 - $input_delay}]
    set through_worst [expr {max($through_worst, $delay)}]
  } elseif {$depth <= 2} {
    incr registered
  } else {
    incr logic
  }
}
puts $report "outputs [llength $unit_outputs] unit output bits: $registered from a flop,\
  $logic through logic, $through from an input, $untimed with no timing path"
puts $report "through [format %.3f $through_worst] ns worst from an input to a unit output"

# A path from an input to a unit output continues in the next unit, so it is
# added up from the figures of the units on its way.
if {[llength $unit_outputs]} {
  set_false_path -from [all_inputs -no_clocks] -to [get_ports $unit_outputs]
}

puts $report "setup [format %.3f [worst_slack -max]]"
puts $report "hold [format %.3f [worst_slack -min]]"
puts $report "tns [format %.3f [total_negative_slack -max]]"
set pins [lsearch -all -inline -regexp [lmap port [all_inputs -no_clocks] {get_full_name $port}] \
  $pin_ports]
set pin_outputs [lsearch -all -inline -regexp [lmap port [all_outputs] {get_full_name $port}] \
  $pin_ports]
foreach {group from to} {
  reg2reg registers registers
  in2reg inputs registers
  reg2out registers outputs
  in2out inputs outputs
  pin_in pins any
  pin_out any pin_outputs
} {
  set args {}
  switch $from {
    inputs { lappend args -from [all_inputs -no_clocks] }
    registers { lappend args -from [all_registers -clock_pins] }
    pins { lappend args -from [get_ports [lrange "$pins" 0 end]] }
  }
  switch $to {
    outputs { lappend args -to [all_outputs] }
    registers { lappend args -to [all_registers -data_pins] }
    pin_outputs { lappend args -to [get_ports [lrange "$pin_outputs" 0 end]] }
  }
  set path_end ""
  if {!($from eq "pins" && $pins eq "") && !($to eq "pin_outputs" && $pin_outputs eq "")} {
    set path_end [lindex [find_timing_paths {*}$args -path_delay max] 0]
  }
  report_path $report "group $group" $path_end
}

# worst setup slack at each output of the block
foreach name [lsort -unique [lmap port $pin_outputs {regsub {\[.*} $port {}}]] {
  set path_end [lindex [find_timing_paths -to [get_ports $name*] -path_delay max] 0]
  if {$path_end ne ""} {
    puts $report "pin $name [format %.3f [get_property $path_end slack]]\
      [get_full_name [get_property $path_end startpoint]]"
  }
}

# worst recovery and removal check, and the worst path from the reset to the
# APB outputs, which the outside captures
set reset_port [get_ports -quiet rst_ni]
set apb_outputs [get_ports -quiet {pready_o prdata_o* pslverr_o}]
puts $report "reset input [expr {$reset_port eq "" ? "none" : "rst_ni"}]"
foreach {check args} [list \
  recovery {-path_group asynchronous -path_delay max} \
  removal {-path_group asynchronous -path_delay min} \
  apb [list -from $reset_port -to $apb_outputs -path_delay max]] {
  if {$check eq "apb" && ($reset_port eq "" || $apb_outputs eq "")} {
    continue
  }
  set path_end [lindex [find_timing_paths {*}$args] 0]
  report_path $report "reset $check" $path_end
}
close $report

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 3 \
  > $out_dir/worst_paths.txt
report_checks -path_delay min -group_path_count 1 -digits 3 >> $out_dir/worst_paths.txt
