# the netlist with every standard cell replaced by its Liberty function, flat, for Icarus and Verilator
set stdcell_lib $::env(STDCELL_LIB)
set gate_dir $::env(GATE_DIR)

yosys read_liberty -ignore_miss_func $stdcell_lib
foreach lib $::env(SRAM_LIB_SLOW) {
  yosys read_liberty -lib $lib
}
yosys read_rtlil $gate_dir/netlist.il
yosys hierarchy -check -top bht_top
yosys flatten -noscopeinfo
yosys opt_clean -purge

# a cell without a function would leave its outputs undriven
yosys log "gate cells: undriven nets"
yosys check -assert

# icarus keeps the gates of each cell function, so X spreads through them as through the cells
yosys tee -q -o $gate_dir/cells_stat.txt stat
yosys write_verilog -noattr $gate_dir/netlist_flat.v

# Verilator needs about 5 kB per net, and the two nets per cell of the functions would take more
# memory than the machine has, so abc maps the logic between the flops once more to gates of one
# expression each, about one net per cell; the flops stay as they are
yosys opt_merge
foreach digit {0 1 2 3 4 5 6 7 8 9} {
  yosys abc -script {+strash;map} -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX,AOI3,OAI3,AOI4,OAI4 \
    bht_top/c:*${digit}_.*
}
yosys opt_clean -purge
yosys tee -q -o $gate_dir/sim_stat.txt stat
yosys rename bht_top bht_top_netlist
yosys write_verilog -noattr $gate_dir/netlist_sim.v
