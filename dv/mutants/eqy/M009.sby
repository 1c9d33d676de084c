# the changed reset value makes the acceptance stage enable its counters for
# one cycle in which no lane offers a copy, so the intake, lanes and acceptance
# of the unit and of its changed copy are compared at what they hand to the
# FIFOs and the pop stage, offsets and entries only with their writes; the rest
# of the unit is the same in both and sees only these signals, and leaving it
# out keeps the FIFO state out of the proof; the miter resets both in the first
# cycle and starts the flops without a reset at zero, at the reduced sizes of
# dist_intake_miter.sv

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang bht_pkg.sv bht_event_seq.sv bht_dist_intake.sv bht_dist_lane.sv bht_dist_accept.sv gate_bht_pkg.sv gate_bht_event_seq.sv gate_bht_dist_intake.sv gate_bht_dist_lane.sv gate_bht_dist_accept.sv dist_intake_miter.sv --top dist_intake_miter
prep -top dist_intake_miter
flatten
setundef -zero -init

[files]
gold/rtl/bht_pkg.sv
gold/rtl/bht_event_seq.sv
gold/rtl/bht_dist_intake.sv
gold/rtl/bht_dist_lane.sv
gold/rtl/bht_dist_accept.sv
gate_bht_pkg.sv gate/rtl/bht_pkg.sv
gate_bht_event_seq.sv gate/rtl/bht_event_seq.sv
gate_bht_dist_intake.sv gate/rtl/bht_dist_intake.sv
gate_bht_dist_lane.sv gate/rtl/bht_dist_lane.sv
gate_bht_dist_accept.sv gate/rtl/bht_dist_accept.sv
eqy/dist_intake_miter.sv
