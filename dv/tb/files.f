-f rtl/bht.f
dv/sva/bht_accumulator_chk.sv
dv/sva/bht_associator_chk.sv
dv/sva/bht_distributor_chk.sv
dv/sva/bht_egress_chk.sv
dv/sva/bht_event_timer_chk.sv
dv/sva/bht_geom_chk.sv
dv/sva/bht_link_align_chk.sv
dv/sva/bht_link_rx_chk.sv
dv/sva/bht_merger_chk.sv
dv/sva/bht_peak_finder_chk.sv
dv/sva/bht_ram_1p_chk.sv
dv/sva/bht_ram_1r1w_chk.sv
dv/sva/bht_regfile_chk.sv
dv/sva/bht_sector_fifo_chk.sv
dv/sva/bht_schedule_chk.sv
dv/sva/bht_stub_store_chk.sv
dv/sva/bht_track_line_chk.sv
dv/sva/bht_estimator_chk.sv
dv/sva/bht_vertex_chk.sv
dv/sva/bht_tmr_reg_chk.sv
dv/sva/bht_ecc_decode_chk.sv
+incdir+dv/tb
dv/tb/bht_upset_if.sv
dv/tb/bht_tb_pkg.sv
dv/tb/tb_top.sv
