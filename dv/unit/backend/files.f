rtl/bht_pkg.sv
rtl/bht_tmr_reg.sv
rtl/bht_ecc_encode.sv
rtl/bht_event_seq.sv
rtl/bht_merge_intake.sv
rtl/bht_dup_remover.sv
rtl/bht_merge_rank.sv
rtl/bht_merge_output.sv
rtl/bht_merger.sv
rtl/bht_egress.sv
rtl/bht_regfile_counters.sv
rtl/bht_regfile.sv
dv/sva/bht_merger_chk.sv
dv/sva/bht_egress_chk.sv
dv/sva/bht_regfile_chk.sv
dv/sva/bht_tmr_reg_chk.sv
dv/unit/backend/tb_backend.sv
