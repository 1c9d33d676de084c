[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_event_timer.sv bht_schedule.sv bht_event_seq.sv bht_sector_fifo.sv bht_dist_intake.sv bht_dist_lane.sv bht_dist_accept.sv bht_dist_pop.sv bht_distributor.sv bht_bin_rows.sv bht_accumulator.sv bht_event_timer_chk.sv bht_schedule_chk.sv bht_distributor_chk.sv bht_accumulator_chk.sv timer_schedule.sv bank_top.sv --top bank_top
prep -top bank_top
flatten
chformal -remove c:u_distributor.u_chk.* c:*window_count_in_range* %d c:*mask_is_or_of_votes* c:*count_saturates* c:*lock_on_header*
delete t:$check %ci* %n
opt_clean
setundef -zero -init

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_tmr_reg.sv
../../rtl/bht_event_timer.sv
../../rtl/bht_schedule.sv
../../rtl/bht_event_seq.sv
../../rtl/bht_sector_fifo.sv
../../rtl/bht_dist_intake.sv
../../rtl/bht_dist_lane.sv
../../rtl/bht_dist_accept.sv
../../rtl/bht_dist_pop.sv
../../rtl/bht_distributor.sv
../../rtl/bht_bin_rows.sv
../../rtl/bht_accumulator.sv
../../dv/sva/bht_event_timer_chk.sv
../../dv/sva/bht_schedule_chk.sv
../../dv/sva/bht_distributor_chk.sv
../../dv/sva/bht_accumulator_chk.sv
timer_schedule.sv
bank_top.sv
