[tasks]
estimator
line

[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
estimator: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_event_timer.sv bht_schedule.sv bht_event_timer_chk.sv bht_schedule_chk.sv timer_schedule.sv latency_top.sv --top latency_top -G EstimatorEnable=1
line: read_slang -D FORMAL bht_pkg.sv bht_tmr_reg.sv bht_event_timer.sv bht_schedule.sv bht_event_timer_chk.sv bht_schedule_chk.sv timer_schedule.sv latency_top.sv --top latency_top -G EstimatorEnable=0
prep -top latency_top
flatten
chformal -remove c:*period_spacing* c:*due_spacing* c:*due_numbers_consecutive* c:*newest_number*
opt_clean
setundef -zero -init

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_tmr_reg.sv
../../rtl/bht_event_timer.sv
../../rtl/bht_schedule.sv
../../dv/sva/bht_event_timer_chk.sv
../../dv/sva/bht_schedule_chk.sv
timer_schedule.sv
latency_top.sv
