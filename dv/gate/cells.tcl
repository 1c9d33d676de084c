set unit $::env(GATE_UNIT)
set out_dir $::env(GATE_UNIT_DIR)

# cells as their liberty functions, macros as black boxes
yosys read_liberty -ignore_miss_func $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIB_SLOW) {
  yosys read_liberty -lib $lib
}
yosys read_verilog $::env(GATE_NETLIST)
yosys hierarchy -check -top $unit

# flat, with no optimization of the logic
yosys flatten -noscopeinfo
yosys opt_clean

# a cell without a function would leave its outputs undriven
yosys check -assert
yosys tee -q -o $out_dir/cells_stat.txt stat

yosys rename $unit ${unit}_gate
yosys write_verilog -noattr $out_dir/${unit}_gate.v
