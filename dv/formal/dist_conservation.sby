[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D FORMAL_DIST_WATCH bht_pkg.sv bht_tmr_reg.sv bht_event_seq.sv bht_sector_fifo.sv bht_dist_intake.sv bht_dist_lane.sv bht_dist_accept.sv bht_dist_pop.sv bht_distributor.sv bht_distributor_chk.sv dist_top.sv --top dist_top
prep -top dist_top
flatten
chformal -remove c:*membership_rule* c:*g_watch?[234567]?.* c:*g_sector?[234567]?.*
cutpoint w:u_dut.g_sector?[234567]?.u_fifo.entry_q w:u_dut.g_sector?[234567]?.u_fifo.fill_q
cutpoint t:$mul
opt_clean
setundef -zero -init

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_tmr_reg.sv
../../rtl/bht_event_seq.sv
../../rtl/bht_sector_fifo.sv
../../rtl/bht_dist_intake.sv
../../rtl/bht_dist_lane.sv
../../rtl/bht_dist_accept.sv
../../rtl/bht_dist_pop.sv
../../rtl/bht_distributor.sv
../../dv/sva/bht_distributor_chk.sv
dist_top.sv
