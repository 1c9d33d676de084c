rtl/bht_pkg.sv
rtl/bht_tmr_reg.sv
rtl/bht_reset_sync.sv
rtl/bht_ecc_encode.sv
rtl/bht_ecc_decode.sv
rtl/bht_ram_1p.sv
rtl/bht_ram_1r1w.sv
rtl/bht_link_rx.sv
rtl/bht_link_align.sv
rtl/bht_event_timer.sv
rtl/bht_ingress.sv
rtl/bht_schedule.sv
rtl/bht_geom.sv
rtl/bht_sector_fifo.sv
rtl/bht_dist_intake.sv
rtl/bht_dist_lane.sv
rtl/bht_dist_accept.sv
rtl/bht_dist_pop.sv
rtl/bht_distributor.sv
rtl/bht_bin_rows.sv
rtl/bht_stub_store.sv
rtl/bht_accumulator.sv
rtl/bht_peak_finder.sv
rtl/bht_associator.sv
rtl/bht_sector.sv
rtl/bht_track_line.sv
rtl/bht_estimator_mul.sv
rtl/bht_estimator_ends.sv
rtl/bht_estimator_line.sv
rtl/bht_estimator_choice.sv
rtl/bht_estimator_select.sv
rtl/bht_estimator_numerator.sv
rtl/bht_estimator_solve.sv
rtl/bht_estimator_regress.sv
rtl/bht_estimator_control.sv
rtl/bht_estimator_grade.sv
rtl/bht_estimator.sv
rtl/bht_event_seq.sv
rtl/bht_merge_intake.sv
rtl/bht_dup_remover.sv
rtl/bht_merge_rank.sv
rtl/bht_merge_output.sv
rtl/bht_merger.sv
rtl/bht_vertex.sv
rtl/bht_egress.sv
rtl/bht_regfile_counters.sv
rtl/bht_regfile.sv
rtl/bht_top.sv
