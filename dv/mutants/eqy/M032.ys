# The changed bit is the valid field of the fit pipeline, which the output
# replaces with the fit flag of the control pipeline. Once every flop is split
# into its bits and the unread bits are removed, the two copies must prove equal
# flop by flop.

read_slang gold/rtl/bht_pkg.sv gold/rtl/bht_event_seq.sv gold/rtl/bht_estimator_mul.sv gold/rtl/bht_estimator_ends.sv gold/rtl/bht_estimator_line.sv gold/rtl/bht_estimator_choice.sv gold/rtl/bht_estimator_select.sv gold/rtl/bht_estimator_numerator.sv gold/rtl/bht_estimator_solve.sv gold/rtl/bht_estimator_regress.sv gold/rtl/bht_estimator_control.sv gold/rtl/bht_estimator_grade.sv gold/rtl/bht_estimator.sv --top bht_estimator
hierarchy -top bht_estimator
proc
async2sync
flatten
opt_clean
splitcells
opt_clean -purge
rename bht_estimator gold
design -stash gold

read_slang gate/rtl/bht_pkg.sv gate/rtl/bht_event_seq.sv gate/rtl/bht_estimator_mul.sv gate/rtl/bht_estimator_ends.sv gate/rtl/bht_estimator_line.sv gate/rtl/bht_estimator_choice.sv gate/rtl/bht_estimator_select.sv gate/rtl/bht_estimator_numerator.sv gate/rtl/bht_estimator_solve.sv gate/rtl/bht_estimator_regress.sv gate/rtl/bht_estimator_control.sv gate/rtl/bht_estimator_grade.sv gate/rtl/bht_estimator.sv --top bht_estimator
hierarchy -top bht_estimator
proc
async2sync
flatten
opt_clean
splitcells
opt_clean -purge
rename bht_estimator gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
