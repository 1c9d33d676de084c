# the class testbench at the reduced size of rtl/bht_reduced.f, and the gate-level checks of
# each unit of build 1-1 at full size, all outside make ci

REDUCED_DEFINES := $(shell grep '^+define+' rtl/bht_reduced.f)

# tests of dv/tb/tests.list that the reduced size runs, on their own seeds: the main path, and
# the counter saturation, which is skipped at the full size
REDUCED_TESTS := smoke random full_occupancy latency event_counter_saturation
REDUCED_RUNS := $(foreach test,$(TOP_TESTS),\
  $(if $(filter $(lastword $(subst @, ,$(test))),$(REDUCED_TESTS)),top.reduced.$(firstword $(subst @, ,$(test)))))


$(BUILD)/tb/reduced/sim: FORCE
	$(call sim_build,$(@D),tb_top,$(TOP_BUILD_JOBS),-fno-inline $(REDUCED_DEFINES) -f dv/tb/files.f)

$(foreach run,$(REDUCED_RUNS),$(eval $(call top_run_rule,reduced,$(lastword $(subst ., ,$(run))))))

# the counter saturation runs 2.3 million cycles, over ten minutes on a loaded machine
REDUCED_TIMEOUT ?= 3600

.PHONY: reduced $(REDUCED_RUNS)
reduced: tools
	@mkdir -p $(BUILD)/test $(BUILD)/coverage
	@$(MAKE) -j$(words $(REDUCED_RUNS)) TEST_TIMEOUT=$(REDUCED_TIMEOUT) $(REDUCED_RUNS) || true
	@$(MAKE) test-summary SUMMARY_RUNS="$(REDUCED_RUNS)"

# gate level, one unit of build 1-1 at a time

GATE_DIR := $(BUILD)/gate
GATE_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref
GATE_STDCELL_LIB := $(GATE_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
GATE_CELL_MODELS := $(GATE_LIB_DIR)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(GATE_LIB_DIR)/sg13g2_stdcell/verilog/sg13g2_udp.v
GATE_SRAM_MODELS := $(SRAM_VERILOG) \
  $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GATE_NETLISTS := $(SYNTH_OUT)
GATE_UNITS ?= $(SYNTH_UNITS)
GATE_TEST := smoke
GATE_TEST_LINE := $(firstword $(foreach test,$(TOP_TESTS),\
  $(if $(filter $(lastword $(subst @, ,$(test))),$(GATE_TEST)),$(firstword $(subst @, ,$(test))))))
GATE_TIMEOUT ?= 3600
GATE_SVA := $(shell grep '^dv/sva/' dv/tb/files.f)
GATE_TB := $(shell grep -v '^\(-f\|dv/sva/\)' dv/tb/files.f)

# bht_sector has no index, so its gate build takes a copy of rtl/bht_top.sv that passes the
# generate index to the wrapper's added parameter, and only sector 0 runs the netlist
GATE_COPY_bht_sector := GateIndex
gate_copy_params = $(if $(GATE_COPY_$(1)),$(GATE_COPY_$(1))=0)
gate_top = $(if $(GATE_COPY_$(1)),$(GATE_DIR)/$(1)/bht_top.sv)

# the checker bound to the unit itself looks at its internals, which a netlist does not have
gate_checker = $(shell grep -l '^bind $(1) ' $(GATE_SVA))

# outputs that may stay unknown after reset, because the unit documents give them meaning only
# under a valid bit or a start pulse; an output written as <output>:<n> is n structs, and the
# valid field on top of each must still be known, and <output>:<n>:<k> keeps the k lowest bits
# of each struct known as well

# copies read by each unit at its start pulse in sched_<unit>_o, unset until the first event
GATE_DATA_bht_schedule := sched_geom_cfg_o sched_dist_in_cfg_o sched_fill_cfg_o sched_scan_cfg_o \
  sched_assoc_cfg_o sched_assoc_desc_o sched_track_cfg_o sched_merge_cfg_o sched_rank_cfg_o \
  sched_egress_desc_o

# descriptor under align_sched_desc_valid_o
GATE_DATA_bht_ingress := align_sched_desc_o

# stub fields under the stub's valid, and table read data from the acknowledge of a read on
GATE_DATA_bht_geom := geom_dist_stub_o:1 geom_reg_lut_rdata_o

# fields of each popped copy under its own valid
GATE_DATA_bht_distributor := dist_sector_pop_stub_o:16

# track fields under track.valid; sector and candidate number (3 + 4 bits at the bottom) come
# from the control pipeline and must be known
GATE_DATA_bht_estimator := line_merge_track_o:1:7

# lane fields under the lane's valid
GATE_DATA_bht_merger := merge_vertex_track_o:4

# held table request fields and code word under its req bit, never reset
GATE_DATA_bht_regfile := reg_geom_lut_o:1

GATE_ENV = GATE_UNIT=$(1) GATE_UNIT_DIR=$(GATE_DIR)/$(1) GATE_NETLIST=$(GATE_NETLISTS)/$(1)/netlist.v \
  STDCELL_LIB=$(GATE_STDCELL_LIB) SRAM_LIB_SLOW="$(SRAM_LIB_SLOW)" TMPDIR=/tmp

.PHONY: gate gate-tools gate-report $(GATE_UNITS:%=gate-test.%) $(GATE_UNITS:%=gate-reset.%)

gate-tools:
	@for tool in yosys verilator ccache iverilog vvp timeout jq /usr/bin/time; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(GATE_STDCELL_LIB) $(SRAM_LIB_SLOW) $(GATE_CELL_MODELS) $(GATE_SRAM_MODELS); do \
	  [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; \
	done
	@[[ "$(SYNTH_BUILD)" == 1-1 ]] || { echo "error: gate runs build 1-1 only"; exit 1; }
	@[[ -n "$(GATE_TEST_LINE)" ]] || { echo "error: $(GATE_TEST) is not in dv/tb/tests.list"; exit 1; }

# the netlist of make synth-unit, made again where it is missing or older than the RTL, flat in
# the liberty functions of its cells for Verilator
$(GATE_DIR)/%/cells.time: $(GATE_NETLISTS)/%/netlist.v dv/gate/cells.tcl | gate-tools
	@mkdir -p $(@D)
	@echo "gate $*: yosys cell functions, log in $(@D)/cells.log"
	@$(call GATE_ENV,$*) /usr/bin/time -f '%e %M' -o $@.part \
	  yosys -q -l $(@D)/cells.log -c dv/gate/cells.tcl > /dev/null 2>&1 \
	  || { tail -n 25 $(@D)/cells.log; echo "error: gate $* cell functions failed, log in $(@D)/cells.log"; exit 1; }
	@mv $@.part $@

# the unit's module name over the netlist where its parameters are those of the synthesis and
# over the renamed RTL elsewhere
$(GATE_DIR)/%/wrapper.sv: rtl/%.sv dv/gate/wrapper.awk syn/synth.mk dv/gate/gate.mk
	@mkdir -p $(@D)
	@awk -v unit=$* -v params="$(params_$*) $(call gate_copy_params,$*)" -v copy=$(GATE_COPY_$*) \
	  -f dv/gate/wrapper.awk $< > $@ || { rm -f $@; exit 1; }
	@sed 's/^module $*\b/module $*_rtl/' $< > $(@D)/$*_rtl.sv

# the instance is found whatever its spacing, and exactly one must be changed
gate_loop := (for\s*\(\s*genvar\s+(\w+)\b[^;]*;[^;]*;[^)]*\)\s*begin\s*:\s*\w+\s+)
$(GATE_DIR)/%/bht_top.sv: rtl/bht_top.sv dv/gate/gate.mk
	@mkdir -p $(@D)
	@perl -0777 -pe '$$count = s/$(gate_loop)$*(\s+\w+\s*\()/$$1$* #(.$(GATE_COPY_$*)($$2))$$3/g; END { exit($$count != 1) }' \
	  $< > $@ || { rm -f $@; echo "error: gate $*: no single generate loop of $* in $<"; exit 1; }

# the class testbench with one unit in gates, without coverage and without the unit's own checker;
# BHT_GATE_<unit> leaves out the upset interface's references into the unit. The C++ is compiled
# without optimization, which makes the build several times shorter, because the smoke run takes
# seconds either way.
gate_files = $(filter-out rtl/$(1).sv $(if $(call gate_top,$(1)),rtl/bht_top.sv),$(RTL)) \
  $(call gate_top,$(1)) $(filter-out $(call gate_checker,$(1)),$(GATE_SVA)) \
  $(GATE_DIR)/$(1)/wrapper.sv $(GATE_DIR)/$(1)/$(1)_rtl.sv $(GATE_DIR)/$(1)/$(1)_gate.v \
  $(GATE_SRAM_MODELS) $(GATE_TB)

define gate_rules
$(BUILD)/tb/gate-$(1)/sim: COVERAGE_FLAGS :=
$(BUILD)/tb/gate-$(1)/sim: $(GATE_DIR)/$(1)/cells.time $(GATE_DIR)/$(1)/wrapper.sv $(call gate_top,$(1)) $(RTL) $(GATE_SVA) \
  $(wildcard dv/tb/*.sv dv/tb/*/*.svh) | gate-tools
	@echo "gate $(1): verilator build of tb_top, log in $$(@D)/build.log"
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/$(1)/verilator.time \
	  $$(VERILATOR_SIM) -Wno-lint -Wno-style -DFUNCTIONAL -DBHT_GATE_$(1) -fno-inline --output-groups $(TOP_OUTPUT_GROUPS) \
	  -GEstimatorEnable=1 -GVertexEnable=1 \
	  $$(call gate_files,$(1)) --top-module tb_top -Mdir $$(@D) -o sim > $$(@D)/build.log 2>&1 \
	  || { tail -n 25 $$(@D)/build.log; echo "error: gate $(1) verilator run failed, log in $$(@D)/build.log"; exit 1; }
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/$(1)/compile.time \
	  env MAKEFLAGS= nice -n 5 make -j$(TOP_BUILD_JOBS) -C $$(@D) -f Vtb_top.mk OBJCACHE=ccache OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
	  >> $$(@D)/build.log 2>&1 \
	  || { rm -f $$@; tail -n 25 $$(@D)/build.log; echo "error: gate $(1) testbench build failed, log in $$(@D)/build.log"; exit 1; }

$(call top_run_rule,gate-$(1),$(GATE_TEST_LINE))

# the run must pass and must have used the netlist in exactly one copy of the unit
gate-test.$(1): gate-tools
	@mkdir -p $(BUILD)/test
	@$(MAKE) TEST_TIMEOUT=$(GATE_TIMEOUT) COVERAGE_FLAGS= top.gate-$(1).$(GATE_TEST_LINE)
	@grep -q '^PASS' $(BUILD)/test/top.gate-$(1).$(GATE_TEST_LINE)
	@copies=$$$$(grep -c '^gate: .* runs the netlist' $(BUILD)/test/top.gate-$(1).$(GATE_TEST_LINE).log || true); \
	  [[ $$$$copies == 1 ]] || { echo "error: gate $(1): $$$$copies copies ran the netlist, not one"; exit 1; }

# reset from X in Icarus on the PDK's cell models; outputs other than those of GATE_DATA must
# be known in every cycle after reset
gate-reset.$(1): $(GATE_NETLISTS)/$(1)/netlist.v dv/gate/gate_reset_tb.sv dv/gate/ports.awk | gate-tools
	@mkdir -p $(GATE_DIR)/$(1)
	@awk -v unit=$(1) -v data="$(GATE_DATA_$(1))" -f dv/gate/ports.awk $(GATE_NETLISTS)/$(1)/netlist.v \
	  > $(GATE_DIR)/$(1)/ports.svh || { echo "error: gate $(1): no port list"; exit 1; }
	@echo "gate $(1): icarus reset check, log in $(GATE_DIR)/$(1)/reset.log"
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/$(1)/reset_build.time \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL -s gate_reset_tb -I$(GATE_DIR)/$(1) -o $(GATE_DIR)/$(1)/reset.vvp \
	  dv/gate/gate_reset_tb.sv $(GATE_NETLISTS)/$(1)/netlist.v $(GATE_CELL_MODELS) $(GATE_SRAM_MODELS) \
	  > $(GATE_DIR)/$(1)/reset_build.log 2>&1 \
	  || { tail -n 25 $(GATE_DIR)/$(1)/reset_build.log; echo "error: gate $(1) icarus build failed, log in $(GATE_DIR)/$(1)/reset_build.log"; exit 1; }
	@rc=0; /usr/bin/time -f '%e %M' -o $(GATE_DIR)/$(1)/reset.time \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/$(1)/reset.vvp > $(GATE_DIR)/$(1)/reset.log 2>&1 || rc=$$$$?; \
	  grep '^gate reset' $(GATE_DIR)/$(1)/reset.log | tail -n 12; \
	  if [[ $$$$rc == 0 ]] && grep -qx 'GATE RESET PASSED' $(GATE_DIR)/$(1)/reset.log; then \
	    echo "PASS   gate $(1) reset from X" | tee $(GATE_DIR)/$(1)/reset.result; \
	  else echo "FAIL   gate $(1) reset from X (exit $$$$rc, see $(GATE_DIR)/$(1)/reset.log)" | tee $(GATE_DIR)/$(1)/reset.result; exit 1; fi
endef

$(foreach unit,$(GATE_UNITS),$(eval $(call gate_rules,$(unit))))

# one row per unit: cells, peak memory of the Verilator steps and the two results
gate-report:
	@status=0; \
	printf '%-16s %8s %8s %11s %11s %-6s %-6s\n' unit cells gates verilator compile test reset; \
	for unit in $(GATE_UNITS); do \
	  dir=$(GATE_DIR)/$$unit; test=$(BUILD)/test/top.gate-$$unit.$(GATE_TEST_LINE); \
	  cells=$$(jq '.design.num_cells' $(GATE_NETLISTS)/$$unit/stat.json 2> /dev/null || true); \
	  gates=$$(awk '/^ +[0-9]+ +cells$$/ { print $$1; exit }' $$dir/cells_stat.txt 2> /dev/null || true); \
	  verilator=$$(tail -qn 1 $$dir/verilator.time 2> /dev/null | awk '{ printf "%d s %.1f GB", $$1, $$2 / 1048576 }' || true); \
	  compile=$$(tail -qn 1 $$dir/compile.time 2> /dev/null | awk '{ printf "%d s %.1f GB", $$1, $$2 / 1048576 }' || true); \
	  result=$$(head -qn 1 $$test 2> /dev/null | awk '{ print $$1 }' || true); \
	  reset=$$(awk '{ print $$1 }' $$dir/reset.result 2> /dev/null || true); \
	  printf '%-16s %8s %8s %11s %11s %-6s %-6s\n' $$unit "$${cells:-none}" "$${gates:-none}" \
	    "$${verilator:-none}" "$${compile:-none}" "$${result:-none}" "$${reset:-none}"; \
	  [[ "$$result" == PASS && "$$reset" == PASS ]] || status=1; \
	done; \
	exit $$status

# every unit in turn, so that one large testbench build runs at a time
gate: gate-tools
	@status=0; \
	for unit in $(GATE_UNITS); do \
	  $(MAKE) gate-test.$$unit || status=1; \
	  $(MAKE) gate-reset.$$unit || status=1; \
	done; \
	for unit in $(GATE_UPSET_UNITS); do $(MAKE) gate-upset.$$unit || status=1; done; \
	$(MAKE) gate-report || status=1; \
	exit $$status

# upset check, two copies of a unit's netlist in Icarus from reset with the same inputs; in the
# second, one net is forced to its opposite value over one rising edge. A case upsets one copy of
# a protected register and must leave every output equal and be counted as often as the unit's
# file in dv/gate says. A control forces the voted output over the same edge and must change an
# output, which shows that the comparison sees a wrong value of that register. The copies reload
# from a vote of their own in the netlist, so a control lasts one cycle and shows only where the
# register is read in that cycle.
GATE_UPSET_UNITS := bht_regfile bht_reset_sync
GATE_UPSET_SEED ?= 1
GATE_UPSET_CASES_bht_regfile := staging_copy1_bit425 active_copy2_bit300 scrub_copy0 pending_copy1 \
  hold_copy2_bit7 hold_full_copy1 request_copy0_valid
GATE_UPSET_CONTROLS_bht_regfile := staging_vote_bit425 active_vote_bit300 scrub_vote \
  hold_full_vote
GATE_UPSET_CASES_bht_reset_sync := chain0_meta chain1_meta chain2_meta chain0_last chain1_last \
  chain2_last chain2_last_reset chain0_meta_release chain1_last_release
GATE_UPSET_CONTROLS_bht_reset_sync := vote vote_release
# outputs that tell of an upset, compared by the count instead
GATE_UPSET_REPORT_bht_reset_sync := reset_reg_upset_o

.PHONY: $(GATE_UPSET_UNITS:%=gate-upset.%)

define gate_upset_rules
gate-upset.$(1): $(GATE_NETLISTS)/$(1)/netlist.v dv/gate/gate_upset_tb.sv dv/gate/upset_$(1).svh \
  dv/gate/upset_ports.awk rtl/bht_pkg.sv | gate-tools
	@dir=$(GATE_DIR)/$(1)/upset; rm -rf $$$$dir && mkdir -p $$$$dir; \
	awk -v unit=$(1) -v report="$(GATE_UPSET_REPORT_$(1))" -f dv/gate/upset_ports.awk $$< \
	  > $$$$dir/upset_ports.svh || { echo "error: gate $(1): no port list"; exit 1; }; \
	grep -E '^\s*localparam logic \[15:0\] Addr\w+ = ' rtl/bht_pkg.sv > $$$$dir/addresses.svh; \
	echo "gate $(1): icarus upset check, logs in $$$$dir"; \
	/usr/bin/time -f '%e %M' -o $$$$dir/build.time \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL '-DGATE_UPSET_UNIT="upset_$(1).svh"' -s gate_upset_tb \
	  -I$$$$dir -Idv/gate -o $$$$dir/upset.vvp dv/gate/gate_upset_tb.sv $$< $(GATE_CELL_MODELS) \
	  $(GATE_SRAM_MODELS) > $$$$dir/build.log 2>&1 \
	  || { tail -n 25 $$$$dir/build.log; echo "error: gate $(1) icarus build failed, log in $$$$dir/build.log"; exit 1; }; \
	status=0; \
	for run in $(GATE_UPSET_CASES_$(1):%=%@equal) $(GATE_UPSET_CONTROLS_$(1):%=%@differ); do \
	  name=$$$${run%@*}; outcome=$$$${run#*@}; rc=0; \
	  /usr/bin/time -f '%e %M' -o $$$$dir/$$$$name.time timeout $(GATE_TIMEOUT) vvp -n $$$$dir/upset.vvp \
	    +upset=$$$$name +expect=$$$$outcome +seed=$(GATE_UPSET_SEED) > $$$$dir/$$$$name.log 2>&1 || rc=$$$$?; \
	  summary=$$$$(grep -m 1 "^gate upset $$$$name: .* cycles" $$$$dir/$$$$name.log || echo "no summary"); \
	  if [[ $$$$rc == 0 ]] && grep -qx 'GATE UPSET PASSED' $$$$dir/$$$$name.log; then \
	    echo "PASS   $$$$summary, $$$$outcome expected"; \
	  else echo "FAIL   $$$$summary, $$$$outcome expected (exit $$$$rc, see $$$$dir/$$$$name.log)"; status=1; fi; \
	done | tee $$$$dir/upset.result; \
	! grep -q '^FAIL' $$$$dir/upset.result && [[ -s $$$$dir/upset.result ]]
endef

$(foreach unit,$(GATE_UPSET_UNITS),$(eval $(call gate_upset_rules,$(unit))))
