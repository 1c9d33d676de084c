# map bht_top to the SG13G2 cells at the slow corner, hierarchy kept
set estimator $::env(ESTIMATOR_ENABLE)
set vertex $::env(VERTEX_ENABLE)
set stdcell_lib $::env(STDCELL_LIB)
set out_dir $::env(SYNTH_DIR)

# abc aims at the clock period of the sdc
set sdc_file [open $::env(SDC_FILE) r]
set sdc_text [read $sdc_file]
close $sdc_file
if {![regexp {set clock_period ([0-9.]+)} $sdc_text -> clock_period]} {
  error "no clock_period in $::env(SDC_FILE)"
}
set clock_period_ps [expr {int($clock_period * 1000)}]

set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

set slang_args [list -D BHT_SRAM_MACROS -f rtl/bht.f --keep-hierarchy --ignore-assertions]
set top_args [list --top bht_top -G EstimatorEnable=$estimator -G VertexEnable=$vertex]

# units of which every copy is the same module, mapped once
set sector_unit bht_sector
set loop_units {bht_link_rx bht_sector_fifo}

proc read_macros {} {
  foreach lib $::env(SRAM_LIB_SLOW) {
    yosys read_liberty -lib $lib
  }
}

# parameter lines of every instance of a module, by instance
proc instance_parameters {module} {
  set text [yosys tee -q -s result.string dump t:$module]
  set result {}
  foreach block [lrange [split [string map [list "\n  cell " \x01] $text] \x01] 1 end] {
    set lines [split $block \n]
    set params [lsort [lsearch -all -inline -regexp $lines {^\s+parameter }]]
    lappend result [lindex $lines 0] $params
  }
  return $result
}

# The run stops after the generic mapping and writes a checkpoint, so that an
# interrupted cell mapping restarts from there.
set stage $::env(SYNTH_STAGE)

if {$stage eq "coarse"} {
  # The front end gives every instance a module of its own. Loop copies are
  # merged only where the black-boxed instances show that all copies take the
  # same parameter values.
  read_macros
  yosys read_slang {*}$slang_args {*}$top_args --blackboxed-module $sector_unit \
    {*}[concat {*}[lmap unit $loop_units {list --blackboxed-module $unit}]]
  foreach unit $loop_units {
    set reference {}
    set count 0
    foreach {instance params} [instance_parameters $unit] {
      incr count
      if {$count == 1} {
        set reference $params
      } elseif {$params ne $reference} {
        error "synth: $unit instance $instance takes other parameters than the first"
      }
    }
    if {$count < 2} {
      error "synth: fewer than two instances of $unit"
    }
    yosys log "synth: $count instances of $unit take the same [llength $reference] parameters"
  }
  yosys design -reset

  # The sectors take no parameters, so one copy is read on its own and bht_top
  # instantiates it eight times.
  read_macros
  yosys read_slang {*}$slang_args --top $sector_unit
  yosys read_slang {*}$slang_args {*}$top_args --blackboxed-module $sector_unit

  # a black-boxed instance carries the localparams of the sector, which the
  # module read on its own does not declare
  set sector_params {}
  foreach {instance params} [instance_parameters $sector_unit] {
    foreach line $params {
      lappend sector_params [string trimleft [lindex [split [string trim $line]] 1] \\]
    }
  }
  foreach name [lsort -unique $sector_params] {
    yosys setparam -unset $name t:$sector_unit
  }

  foreach unit $loop_units {
    set copies [lsort [yosys tee -q -s result.string select -list-mod $unit\$*]]
    if {[llength $copies] < 2} {
      error "synth: fewer than two modules of $unit"
    }
    yosys chtype -set [lindex $copies 0] t:$unit\$*
  }

  yosys hierarchy -check -top bht_top
  yosys tee -q -o $out_dir/hierarchy.txt ls

  # coarse
  yosys synth -top bht_top -booth -run :fine

  # fine, with parallel-prefix adders
  yosys opt -fast -full
  yosys memory_map
  yosys opt -full
  yosys techmap -map +/techmap.v -map +/choices/kogge-stone.v
  yosys opt -fast
  yosys log "synth: flop memories left after memory_map"
  yosys select -assert-none t:\$mem_v2 t:\$mem
  yosys write_rtlil $out_dir/coarse.il
} else {
  yosys read_rtlil $out_dir/coarse.il

  # cells
  yosys dfflibmap -liberty $stdcell_lib {*}$dont_use
  yosys opt
  # with a driver and a load given, abc also buffers and sizes, which matters
  # here because no placement step repairs fanout before timing
  set constr_file [open $out_dir/abc.constr w]
  puts $constr_file "set_driving_cell sg13g2_buf_4"
  puts $constr_file "set_load 6.0"
  close $constr_file
  yosys abc -D $clock_period_ps -constr $out_dir/abc.constr -liberty $stdcell_lib {*}$dont_use
  yosys setundef -zero
  yosys splitnets
  yosys opt_clean -purge
  yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  yosys opt_clean -purge

  # the cell library tells the check which cell pins drive
  yosys read_liberty -lib $stdcell_lib
  yosys tee -q -o $out_dir/check.txt check -mapped -assert
  yosys tee -q -o $out_dir/stat.txt stat -top bht_top -liberty $stdcell_lib
  yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/bht_top.v
}
