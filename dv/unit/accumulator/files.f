rtl/bht_pkg.sv
rtl/bht_bin_rows.sv
rtl/bht_accumulator.sv
rtl/bht_peak_finder.sv
dv/sva/bht_accumulator_chk.sv
dv/sva/bht_peak_finder_chk.sv
dv/unit/accumulator/acc_tb_pkg.sv
dv/unit/accumulator/tb_accumulator.sv
