# one row of the layout table for the unit in PNR_UNIT_DIR; any missing figure is an error
package require json

set unit $::env(UNIT)
set platform_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2
set base $::env(PNR_UNIT_DIR)
set results $base/results/ihp-sg13g2/$unit/base
set logs $base/logs/ihp-sg13g2/$unit/base

proc metrics {file} {
  if {![file exists $file]} {
    error "pnr $::unit: $file not found"
  }
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return [json::json2dict $text]
}

proc metric {values key} {
  if {![dict exists $values $key]} {
    error "pnr $::unit: metric $key missing"
  }
  return [dict get $values $key]
}

set finish [metrics $logs/6_report.json]
set route [metrics $logs/5_2_route.json]
set cells [metric $finish finish__design__instance__count__stdcell]
set area [metric $finish finish__design__instance__area__stdcell]
set utilization [metric $finish finish__design__instance__utilization]
set drc [metric $route detailedroute__route__drc_errors]

define_corners slow fast
foreach lib $::env(SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIBS) {
  read_liberty -corner fast $lib
}
foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef] {
  if {![file exists $file]} {
    error "pnr $unit: $file not found"
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

set slacks {}
foreach corner {slow fast} {
  foreach kind {max min} {
    lappend slacks [format %.3f [expr {[sta::worst_slack_scene [sta::find_scene $corner] $kind] * 1e9}]]
  }
}

# recovery and removal at the asynchronous clear pins that rst_ni reaches; a
# unit whose flops all have their clear tied off has none to report
set reset_clears 0
foreach pin [all_registers -async_pins] {
  set tied 0
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction==output"] {
    if {[string match sg13g2_tie* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 1
    }
  }
  if {!$tied} {
    incr reset_clears
  }
}
foreach corner {slow fast} {
  foreach {check kind} {recovery max removal min} {
    if {$reset_clears == 0} {
      lappend slacks none
      continue
    }
    set path_end [lindex [find_timing_paths -path_group asynchronous -path_delay $kind \
      -scenes $corner] 0]
    if {$path_end eq ""} {
      error "pnr $unit: no $check check at the $corner corner"
    }
    lappend slacks [format %.3f [get_property $path_end slack]]
  }
}

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# every supply pin of a macro on the grid, and the grid connected
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  incr macros
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND} && [$iterm getNet] eq "NULL"} {
      error "pnr $unit: [$inst getName] [[$iterm getMTerm] getName] is not connected"
    }
  }
}
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    error "pnr $unit: power grid of $net: $message"
  }
}

puts [format "%-18s %8d %12.0f %6.1f %s %6d %6d %6d %-7s" $unit $cells $area \
  [expr {$utilization * 100}] [join [lmap slack $slacks {format %8s $slack}] " "] $drc $unrouted \
  $macros $::env(PNR_SIZE)]
