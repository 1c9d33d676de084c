[tasks]
narrow
wide

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
narrow: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=3
wide: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=64
prep -top tmr_top
flatten
narrow: tcl tmr_upset.tcl 3
wide: tcl tmr_upset.tcl 64
opt_clean

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_tmr_reg.sv
../../dv/sva/bht_tmr_reg_chk.sv
tmr_top.sv
tmr_upset.tcl
