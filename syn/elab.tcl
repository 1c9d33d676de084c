# elaborate bht_top with SRAM macros and reject latches, loops and bad drivers
set estimator $::env(ESTIMATOR_ENABLE)
set vertex $::env(VERTEX_ENABLE)
# rtl/bht_reduced.f elaborates the reduced size
set file_list [expr {[info exists ::env(ELAB_FILE_LIST)] ? $::env(ELAB_FILE_LIST) : "rtl/bht.f"}]

foreach file $::env(SRAM_VERILOG) {
  yosys read_verilog -lib -DFUNCTIONAL $file
}

yosys read_slang -D BHT_SRAM_MACROS -f $file_list --top bht_top \
  -G EstimatorEnable=$estimator -G VertexEnable=$vertex
yosys hierarchy -check -top bht_top
yosys proc
yosys flatten
yosys tee -q -o $::env(ELAB_STAT) stat

yosys log "elab check: latches"
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

# an incomplete always_comb shows up here as a loop through a mux
yosys log "elab check: combinational loops"
yosys scc -expect 0

yosys log "elab check: undriven and multiply driven nets, initial values"
yosys check -assert -noinit -nolatches

# the frontend ties a variable that nothing assigns to x through a buffer
yosys log "elab check: variables never assigned"
yosys setundef -anyseq
yosys select -assert-none t:\$anyseq %co %co:+\[A\] t:\$buf %i %co:+\[Y\]
