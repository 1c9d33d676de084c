rtl/bht_pkg.sv
rtl/bht_event_seq.sv
rtl/bht_bin_rows.sv
rtl/bht_associator.sv
dv/sva/bht_associator_chk.sv
dv/unit/associator/assoc_tb_pkg.sv
dv/unit/associator/tb_associator.sv
