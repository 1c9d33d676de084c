[tasks]
narrow: width3
wide: width64
narrow_sync: width3
wide_sync: width64
narrow_none: width3
wide_none: width64

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
narrow: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=3
wide: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=64
narrow_sync: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=3 -G ResetMode=bht_pkg::ResetSync
wide_sync: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=64 -G ResetMode=bht_pkg::ResetSync
narrow_none: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=3 -G ResetMode=bht_pkg::ResetNone
wide_none: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_tmr_reg_chk.sv tmr_top.sv --top tmr_top -G Width=64 -G ResetMode=bht_pkg::ResetNone
prep -top tmr_top
flatten
width3: tcl tmr_upset.tcl 3
width64: tcl tmr_upset.tcl 64
opt_clean

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_tmr_reg.sv
../../dv/sva/bht_tmr_reg_chk.sv
tmr_top.sv
tmr_upset.tcl
