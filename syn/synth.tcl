# map one unit to the SG13G2 cells at the slow corner, out of context
set unit $::env(SYNTH_UNIT)
set stdcell_lib $::env(STDCELL_LIB)
set out_dir $::env(SYNTH_DIR)
set clock_period_ps [expr {int($::env(CLOCK_PERIOD) * 1000)}]

set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

set unit_args [list --top $unit]
foreach param $::env(SYNTH_PARAMS) {
  lappend unit_args -G $param
}

# read
foreach lib $::env(SRAM_LIB_SLOW) {
  yosys read_liberty -lib $lib
}
yosys read_slang -D BHT_SRAM_MACROS -f rtl/bht.f --keep-hierarchy --ignore-assertions \
  {*}$unit_args
yosys hierarchy -check -top $unit
yosys tee -q -o $out_dir/hierarchy.txt ls

# bits held in three copies and flops kept apart for that, counted on a flat
# copy of the design; the reset synchronizer's chains are kept flops too
yosys design -save elaborated
yosys flatten
yosys splitnets
yosys tee -q -o $out_dir/tmr_bits.txt select -count w:*copy0_q* w:$* %d
yosys simplemap t:*dff*
yosys tee -q -o $out_dir/tmr_kept.txt select -count a:keep t:\$_*DFF* %i
yosys design -load elaborated

# The modules that the unit instantiates keep their hierarchy, so that the
# report shows them, and everything below them is flattened into them. A
# helper's output that its parent leaves unused then loses its logic.
yosys select -set children $unit/* %M
yosys setattr -mod -set keep_hierarchy 1 @children
yosys flatten

# generic, with the stock adder and comparator mapping
yosys synth -top $unit -booth -noabc
yosys log "synth: flop memories left after memory_map"
yosys select -assert-none t:\$mem_v2 t:\$mem

# cells
yosys dfflibmap -liberty $stdcell_lib {*}$dont_use
yosys opt
yosys abc -D $clock_period_ps -liberty $stdcell_lib {*}$dont_use
yosys setundef -zero
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys opt_clean -purge

# the cell library tells the check which cell pins drive
yosys read_liberty -lib $stdcell_lib
yosys tee -q -o $out_dir/check.txt check -mapped -assert
yosys tee -q -o $out_dir/stat.txt stat -top $unit -liberty $stdcell_lib
yosys tee -q -o $out_dir/stat.json stat -json -top $unit -liberty $stdcell_lib
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v

# flops left of the copies, which carry the keep attribute
yosys design -save mapped
yosys flatten
yosys tee -q -o $out_dir/tmr_flops.txt select -count a:keep t:sg13g2_*df* %i
yosys design -load mapped
