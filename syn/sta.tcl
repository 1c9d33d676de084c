# setup timing of the synthesized netlist at the slow corner
set out_dir $::env(SYNTH_DIR)
set path_count 20
set critical_limit 100000
set critical_slack 1.5

read_liberty $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIB_SLOW) {
  read_liberty $lib
}

# The eight sectors are one module, and so are the eight intake FIFOs. Copy 0
# of each is linked in full and copies 1 to 7 become black boxes, because the
# whole netlist takes more memory than OpenSTA can have here (11 GB were not
# enough for build 0-0). Every copy has the same neighbours, so every distinct
# path is still timed once.
set replicas {
  {^  (bht_sector) +(\\g_sector\[[1-9]\]\.u_sector +\()$} bht_sector_copy
  {^  (\\bht_sector_fifo\S*) +(\\g_sector\[[1-9]\]\.u_fifo +\()$} bht_sector_fifo_copy
}
set netlist_in [open $out_dir/bht_top.v r]
set netlist_out [open $out_dir/bht_top_sta.v w]
set box_count 0
while {[gets $netlist_in line] >= 0} {
  foreach {pattern box} $replicas {
    if {[regexp $pattern $line -> type instance]} {
      set line "  $box $instance"
      incr box_count
    }
  }
  puts $netlist_out $line
}
close $netlist_in
close $netlist_out
if {$box_count != 14} {
  error "sta: $box_count sector and FIFO copies found instead of 14"
}

read_verilog $out_dir/bht_top_sta.v
link_design bht_top
file delete $out_dir/bht_top_sta.v
read_sdc $::env(SDC_FILE)

# No net has a placement yet, so every net takes the default wire load of the
# cell library.
set_wire_load_mode top
set_wire_load_model -name 1k

# Placement builds a buffer tree on every net of more than 16 loads, and no
# such tree exists yet. Each of these nets therefore gets a chain of
# sg13g2_buf_4 as deep as a tree of 16 loads per buffer, and every net of the
# chain carries the load of 16 pins (83 fF with the wire load). This is the
# path of the tree to each load, and every logic cell stays on its path.
# Input ports keep their nets, because the outside drives them.
set tree_fanout 16
set tree_net_load 0.083
set tree_buffer sg13g2_buf_4

proc tree_levels {fanout} {
  set levels 0
  set reach 1
  while {$reach < $fanout} {
    set reach [expr {$reach * $::tree_fanout}]
    incr levels
  }
  return $levels
}

# A pin of a black-boxed copy counts the loads behind the same port of copy 0.
proc copy_loads {pin} {
  set name [get_full_name $pin]
  regsub {g_sector\[[0-9]\]\.u_(sector|fifo)/} $name {g_sector[0].u_\1/} reference
  if {[info exists ::copy_load_cache($reference)]} {
    return $::copy_load_cache($reference)
  }
  set inner [string range $reference 0 [string last / $reference]]
  set count 0
  set port_pin [sta::find_pin $reference]
  if {$port_pin ne "NULL"} {
    set iterator [[$port_pin net] connected_pin_iterator]
    while {[$iterator has_next]} {
      set other [$iterator next]
      if {[$other is_leaf] && [$other is_load] &&
          [string first $inner [get_full_name $other]] == 0} {
        incr count
      }
    }
    $iterator finish
  }
  set ::copy_load_cache($reference) $count
  return $count
}

proc effective_fanout {net} {
  set count 0
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {![$pin is_leaf] || ![$pin is_load]} {
      continue
    }
    if {[string match *_copy [get_property [$pin instance] ref_name]]} {
      incr count [expr {max(1, [copy_loads $pin])}]
    } else {
      incr count
    }
  }
  $iterator finish
  return $count
}

set clock_ports [lmap port [get_property [all_clocks] sources] {get_full_name $port}]

set_max_fanout $tree_fanout [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set fanout_report [sta::redirect_string_end]

set tree_count 0
set tree_buffers 0
set tree_largest 0
set port_count 0
foreach line [split $fanout_report \n] {
  if {![regexp {^(\S+)\s+[0-9]+\s+[0-9]+\s} $line -> name]} {
    continue
  }
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  set driver [sta::find_pin $name]
  if {$driver eq "NULL"} {
    error "sta: the driver $name is not found"
  }
  if {[$driver is_top_level_port]} {
    incr port_count
    continue
  }
  set cell [$driver instance]
  if {[string match sg13g2_tie* [get_property $cell ref_name]]} {
    continue
  }
  set net [$driver net]
  set fanout [effective_fanout $net]
  if {$fanout <= $tree_fanout} {
    continue
  }
  set parent [$cell parent]
  set prefix [expr {$parent eq [sta::top_instance] ? "" : "[get_full_name $parent]/"}]

  disconnect_pin $net $driver
  set feed [make_net ${prefix}fanout_tree_${tree_count}_net]
  connect_pin $feed $driver
  set levels [tree_levels $fanout]
  for {set level 1} {$level <= $levels} {incr level} {
    set buffer ${prefix}fanout_tree_${tree_count}_$level
    make_instance $buffer $tree_buffer
    connect_pin $feed $buffer/A
    if {$level == $levels} {
      connect_pin $net $buffer/X
      set feed $net
    } else {
      set feed [make_net ${buffer}_net]
      connect_pin $feed $buffer/X
    }
    set_load -subtract_pin_load $tree_net_load $feed
  }
  incr tree_count
  incr tree_buffers $levels
  set tree_largest [expr {max($tree_largest, $fanout)}]
}

# unit of a pin: the hierarchical instance around its cell, and its module
proc pin_unit {pin} {
  set top [sta::top_instance]
  set cell [$pin instance]
  if {$cell eq $top} {
    return [list port port]
  }
  set parent [$cell parent]
  if {$parent eq $top} {
    return [list bht_top bht_top]
  }
  set module [get_property $parent ref_name]
  regsub {\$.*} $module {} module
  return [list [get_full_name $parent] $module]
}

set report [open $out_dir/timing.txt w]

puts $report "wns [format %.3f [worst_slack -max]]"
puts $report "tns [format %.3f [total_negative_slack -max]]"
puts $report "trees $tree_count nets with $tree_buffers buffers, largest fanout\
  $tree_largest, $port_count input ports left as they are"
flush $report

set paths [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
set rank 0
foreach path_end $paths {
  if {$rank == $path_count} {
    break
  }
  incr rank
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  lassign [pin_unit $start] start_instance start_module
  lassign [pin_unit $end] end_instance end_module
  puts $report [format "path %2d slack %8.3f from %s to %s" $rank \
    [get_property $path_end slack] $start_module $end_module]
  puts $report "  start [get_full_name $start] ($start_instance)"
  puts $report "  end   [get_full_name $end] ($end_instance)"
}
if {$rank == 0} {
  error "sta: no timing path found"
}

# every endpoint within 1.5 ns of failing, by the modules its worst path
# starts and ends in
set pairs [dict create]
set failing 0
set critical 0
foreach path_end [find_timing_paths -path_delay max -group_path_count $critical_limit \
                    -endpoint_path_count 1 -slack_max $critical_slack] {
  incr critical
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    incr failing
  }
  set key "[lindex [pin_unit [get_property $path_end startpoint]] 1] to\
    [lindex [pin_unit [get_property $path_end endpoint]] 1]"
  if {[dict exists $pairs $key]} {
    lassign [dict get $pairs $key] worst count
    dict set pairs $key [list [expr {min($worst, $slack)}] [incr count]]
  } else {
    dict set pairs $key [list $slack 1]
  }
}
set more [expr {$critical >= $critical_limit ? " or more" : ""}]
puts $report "failing $failing endpoints$more"
puts $report "critical $critical endpoints$more below $critical_slack ns"
foreach key [lsort -command {apply {{a b} {
    expr {[lindex [dict get $::pairs $a] 0] < [lindex [dict get $::pairs $b] 0] ? -1 : 1}
  }}} [dict keys $pairs]] {
  lassign [dict get $pairs $key] worst count
  puts $report [format "unit %8.3f %7d %s" $worst $count $key]
}
close $report

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 3 > $out_dir/worst_paths.txt
