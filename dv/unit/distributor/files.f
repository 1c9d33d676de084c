rtl/bht_pkg.sv
rtl/bht_tmr_reg.sv
rtl/bht_event_seq.sv
rtl/bht_sector_fifo.sv
rtl/bht_dist_intake.sv
rtl/bht_dist_lane.sv
rtl/bht_dist_accept.sv
rtl/bht_dist_pop.sv
rtl/bht_distributor.sv
dv/sva/bht_sector_fifo_chk.sv
dv/sva/bht_distributor_chk.sv
dv/sva/bht_tmr_reg_chk.sv
dv/unit/distributor/dist_tb_pkg.sv
dv/unit/distributor/tb_distributor.sv
