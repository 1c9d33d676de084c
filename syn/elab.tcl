# elaborate bht_top with SRAM macros and reject latches, loops and bad drivers
set estimator $::env(ESTIMATOR_ENABLE)
set vertex $::env(VERTEX_ENABLE)
# rtl/bht_reduced.f elaborates the reduced size
set file_list [expr {[info exists ::env(ELAB_FILE_LIST)] ? $::env(ELAB_FILE_LIST) : "rtl/bht.f"}]

proc count {selection} {
  regexp {(\d+) objects} [yosys tee -q -s result.string select -count $selection] -> number
  return $number
}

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
  yosys select -set macros t:RM_IHPSG13_1P_256x64_c2_bm_bist t:RM_IHPSG13_1P_256x8_c3_bm_bist %u

  # the cone follows whole wires and cells, so a flop that only shares a bus
  # with a table input is named too
  yosys select -set table_cone @macros %ci1:-\[A_CLK\] %cie*
  yosys select -set table_flops @table_cone %ci1:+\[Q\] @table_cone %d
  yosys select -assert-min 1 @table_flops

  yosys select -set async_flops t:\$adff* t:\$aldff* t:\$dffsr* \
    t:\$_DFF_???_ t:\$_DFFE_????_ t:\$_ALDFF* t:\$_DFFSR*
  yosys select -assert-none @table_flops @async_flops %i

  # no input port either, the block's own rst_ni included
  yosys select -assert-none @table_cone i:* %i

  yosys log "elab result: 18 geometry table macros, none with an asynchronous reset at its inputs"

  # The next two checks read synchronous resets and load enables as flop pins,
  # which opt_dff makes. They work on a copy, because the check of unassigned
  # variables needs the design as read.
  yosys design -push-copy
  foreach pass {{opt_expr -mux_undef} opt_clean opt_dff} {
    yosys tee -q {*}$pass
  }

  yosys log "elab check: synchronous block resets behind a load enable"

  # The block reset is the synchronizer's output, also inverted or ORed with
  # other clears. Its cells are found by their source file, because the flat
  # netlist keeps the output net under the name of one of its loads.
  yosys select -set reset_net t:* a:src=*/bht_reset_sync.sv:* %i %co1 \
    %coe*:+\$not,\$logic_not,\$or,\$logic_or,\$reduce_or
  yosys select -set reset_flops @reset_net %co1:+\[SRST\] @reset_net %d
  yosys select -set reset_registers @reset_flops %co1:+\[Q\] @reset_flops %d
  yosys select -assert-min 1 @reset_flops

  # opt_dff keeps a reset inside the enable as an enable over the reset, and
  # leaves a reset inside another branch as a mux
  yosys select -assert-none @reset_flops t:\$sdffce t:\$_SDFFCE_* %u %i %co1:+\[Q\] w:* %i
  yosys select -set reset_data @reset_net %co1:+\$mux,\$pmux\[S\] @reset_net %d %coe*
  yosys select -assert-none @reset_data %co1:+\[D,EN\] @reset_data %d %co1:+\[Q\] w:* %i

  yosys log "elab result: [count @reset_registers] registers on the synchronous block reset, none with the reset behind its load enable"

  yosys log "elab check: asynchronous resets one register before the geometry tables"

  # The lane register reaches the write enable through its slot bit, which
  # only decides whether a held write takes the cycle. It loads a new lookup
  # in every cycle and holds no write. Its address bits share the wire of
  # that bit, so it is left out by name.
  yosys select -set lane_flops w:u_ingress.u_align.lane_q %ci1:+\[Q\] w:u_ingress.u_align.lane_q %d
  yosys select -assert-min 1 @lane_flops

  # Flops at the write pins and the address, and the flops at their D and
  # enable pins. Reset pins are not followed, because the block reset comes
  # from the synchronizer, whose flops rst_ni clears.
  yosys select -set write_cone @macros %ci1:+\[A_WEN,A_BM,A_DIN,A_ADDR\] %cie*
  yosys select -set write_flops @write_cone %ci1:+\[Q\] @write_cone %d @lane_flops %d
  yosys select -set write_registers @write_flops %co1:+\[Q\] @write_flops %d
  yosys select -set load_cone @write_flops %ci1:+\[D,EN\] %cie*
  yosys select -assert-none @load_cone %ci1:+\[Q\] @async_flops %i %co1:+\[Q\] w:* %i

  yosys log "elab result: [count @write_registers] registers of table writes, none loaded from a flop with an asynchronous reset"

  yosys design -pop
}

# the frontend ties a variable that nothing assigns to x through a buffer
yosys log "elab check: variables never assigned"
yosys setundef -anyseq
yosys select -assert-none t:\$anyseq %co %co:+\[A\] t:\$buf %i %co:+\[Y\]
