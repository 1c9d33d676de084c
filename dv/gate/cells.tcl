# replace every standard cell of the netlist by its Liberty function, so that Verilator can read it
set stdcell_lib $::env(STDCELL_LIB)

yosys read_liberty -ignore_miss_func $stdcell_lib
foreach lib $::env(SRAM_LIB_SLOW) {
  yosys read_liberty -lib $lib
}
yosys read_verilog $::env(GATE_DIR)/netlist.v
yosys hierarchy -check -top bht_top
yosys flatten
yosys opt_clean -purge

# cells without a function would leave their outputs undriven
yosys log "gate cells: undriven nets"
yosys check -assert

yosys rename bht_top bht_top_netlist
yosys write_verilog -noattr $::env(GATE_DIR)/netlist_cells.v
