# the changed reset value only reaches flops that are reset as well, or that are
# written only while the copies agree, so the unit and its changed copy are
# compared at their outputs, each popped stub only while it is valid; the miter
# resets both in the first cycle and starts the flops without a reset at zero,
# at the reduced sizes of distributor_miter.sv

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang bht_pkg.sv bht_tmr_reg.sv bht_event_seq.sv bht_sector_fifo.sv bht_dist_intake.sv bht_dist_lane.sv bht_dist_accept.sv bht_dist_pop.sv bht_distributor.sv gate_bht_pkg.sv gate_bht_tmr_reg.sv gate_bht_event_seq.sv gate_bht_sector_fifo.sv gate_bht_dist_intake.sv gate_bht_dist_lane.sv gate_bht_dist_accept.sv gate_bht_dist_pop.sv gate_bht_distributor.sv distributor_miter.sv --top distributor_miter
prep -top distributor_miter
flatten
setundef -zero -init

[files]
gold/rtl/bht_pkg.sv
gold/rtl/bht_tmr_reg.sv
gold/rtl/bht_event_seq.sv
gold/rtl/bht_sector_fifo.sv
gold/rtl/bht_dist_intake.sv
gold/rtl/bht_dist_lane.sv
gold/rtl/bht_dist_accept.sv
gold/rtl/bht_dist_pop.sv
gold/rtl/bht_distributor.sv
gate_bht_pkg.sv gate/rtl/bht_pkg.sv
gate_bht_tmr_reg.sv gate/rtl/bht_tmr_reg.sv
gate_bht_event_seq.sv gate/rtl/bht_event_seq.sv
gate_bht_sector_fifo.sv gate/rtl/bht_sector_fifo.sv
gate_bht_dist_intake.sv gate/rtl/bht_dist_intake.sv
gate_bht_dist_lane.sv gate/rtl/bht_dist_lane.sv
gate_bht_dist_accept.sv gate/rtl/bht_dist_accept.sv
gate_bht_dist_pop.sv gate/rtl/bht_dist_pop.sv
gate_bht_distributor.sv gate/rtl/bht_distributor.sv
eqy/distributor_miter.sv
