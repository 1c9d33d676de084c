# map the whole reduced-size block flat to the SG13G2 cells at the slow corner
set stdcell_lib $::env(STDCELL_LIB)
set out_dir $::env(GATE_DIR)
set clock_period_ps [expr {int($::env(CLOCK_PERIOD) * 1000)}]

set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

# read
foreach lib $::env(SRAM_LIB_SLOW) {
  yosys read_liberty -lib $lib
}
yosys read_slang -D BHT_SRAM_MACROS -f rtl/bht_reduced.f --top bht_top --ignore-assertions
yosys hierarchy -check -top bht_top

# generic, flat
yosys synth -top bht_top -flatten -booth -noabc
yosys log "gate synth: flop memories left after memory_map"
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

yosys read_liberty -lib $stdcell_lib
yosys tee -q -o $out_dir/check.txt check -mapped -assert
yosys tee -q -o $out_dir/stat.txt stat -top bht_top -liberty $stdcell_lib
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
