+incdir+dv/tb
rtl/bht_pkg.sv
rtl/bht_event_seq.sv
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
dv/sva/bht_estimator_chk.sv
dv/unit/estimator/est_tb_pkg.sv
dv/unit/estimator/tb_estimator.sv
