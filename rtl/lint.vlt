`verilator_config

// package constants serve all units, so no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/bht_pkg.sv"
