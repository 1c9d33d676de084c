# elaborate bht_top with SRAM macros and reject latches, loops and bad drivers
set estimator $::env(ESTIMATOR_ENABLE)
set vertex $::env(VERTEX_ENABLE)
# rtl/bht_reduced.f elaborates the reduced size
set file_list [expr {[info exists ::env(ELAB_FILE_LIST)] ? $::env(ELAB_FILE_LIST) : "rtl/bht.f"}]

foreach file $::env(SRAM_VERILOG) {
  yosys read_verilog -lib -DFUNCTIONAL $file
}

# every instance stays a module of its own unless ELAB_FLAT is set; units
# named in ELAB_BLACKBOX are read as black boxes, because another build has
# checked their bodies with the same parameters
set blackboxes {}
foreach module $::env(ELAB_BLACKBOX) {
  lappend blackboxes --blackboxed-module $module
}
set hierarchy [expr {[info exists ::env(ELAB_FLAT)] ? {} : {--keep-hierarchy}}]
yosys read_slang {*}$hierarchy -D BHT_SRAM_MACROS -f $file_list --top bht_top \
  -G EstimatorEnable=$estimator -G VertexEnable=$vertex {*}$blackboxes
yosys hierarchy -check -top bht_top
yosys proc
yosys tee -q -o $::env(ELAB_STAT) stat

yosys log "elab check: latches"
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

# an incomplete always_comb shows up here as a loop through a mux; loops that
# run through several modules are found by Verilator lint and by the flat
# elaboration of the reduced size
yosys log "elab check: combinational loops inside modules"
yosys scc -expect 0

yosys log "elab check: undriven and multiply driven nets, initial values"
yosys check -assert -noinit -nolatches

# the geometry tables keep their content through a reset, so an asynchronous
# clear that races a write must not move any table macro input
if {[info exists ::env(ELAB_FLAT)]} {
  yosys log "elab check: asynchronous resets at the geometry table inputs"

  # one wide and one narrow macro per link pair
  yosys select -assert-count 9 t:RM_IHPSG13_1P_256x64_c2_bm_bist
  yosys select -assert-count 9 t:RM_IHPSG13_1P_256x8_c3_bm_bist

  # the cone follows whole wires and cells, so a flop that only shares a bus
  # with a table input is named too
  yosys select -set table_cone \
    t:RM_IHPSG13_1P_256x64_c2_bm_bist t:RM_IHPSG13_1P_256x8_c3_bm_bist %u %ci1:-\[A_CLK\] %cie*
  yosys select -set table_flops @table_cone %ci1:+\[Q\] @table_cone %d
  yosys select -assert-min 1 @table_flops

  yosys select -set async_flops t:\$adff* t:\$aldff* t:\$dffsr* \
    t:\$_DFF_???_ t:\$_DFFE_????_ t:\$_ALDFF* t:\$_DFFSR*
  yosys select -assert-none @table_flops @async_flops %i

  # no input port either, the block's own rst_ni included
  yosys select -assert-none @table_cone i:* %i

  yosys log "elab result: 18 geometry table macros, none with an asynchronous reset at its inputs"
}

# the frontend ties a variable that nothing assigns to x through a buffer
yosys log "elab check: variables never assigned"
yosys setundef -anyseq
yosys select -assert-none t:\$anyseq %co %co:+\[A\] t:\$buf %i %co:+\[Y\]
