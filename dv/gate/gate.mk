# the class testbench at the reduced size of rtl/bht_reduced.f, and the gate-level checks of
# the reduced block (build 1-1), all outside make ci

REDUCED_DEFINES := $(shell grep '^+define+' rtl/bht_reduced.f)

# main-path tests of dv/tb/tests.list that the reduced size runs, on their own seeds
REDUCED_TESTS := smoke random full_occupancy latency
REDUCED_RUNS := $(foreach test,$(TOP_TESTS),\
  $(if $(filter $(lastword $(subst @, ,$(test))),$(REDUCED_TESTS)),top.reduced.$(firstword $(subst @, ,$(test)))))


$(BUILD)/tb/reduced/sim: FORCE
	$(call sim_build,$(@D),tb_top,$(TOP_BUILD_JOBS),-fno-inline $(REDUCED_DEFINES) -f dv/tb/files.f)

$(foreach run,$(REDUCED_RUNS),$(eval $(call top_run_rule,reduced,$(lastword $(subst ., ,$(run))))))

.PHONY: reduced $(REDUCED_RUNS)
reduced: tools
	@mkdir -p $(BUILD)/test $(BUILD)/coverage
	@$(MAKE) -j$(words $(REDUCED_RUNS)) $(REDUCED_RUNS) || true
	@$(MAKE) test-summary SUMMARY_RUNS="$(REDUCED_RUNS)"

# gate level

GATE_DIR := $(BUILD)/gate
GATE_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref
GATE_STDCELL_LIB := $(GATE_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
GATE_SRAM_MODELS := $(SRAM_VERILOG) \
  $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GATE_RTL := $(shell grep -v '^\s*\(#\|$$\)' rtl/bht.f)
GATE_TB := $(wildcard dv/tb/*.sv dv/tb/*/*.svh)
GATE_TEST := smoke
GATE_RUN := top.gate.$(firstword $(foreach test,$(TOP_TESTS),\
  $(if $(filter $(lastword $(subst @, ,$(test))),$(GATE_TEST)),$(firstword $(subst @, ,$(test))))))
GATE_TIMEOUT ?= 3600
GATE_ENV := STDCELL_LIB=$(GATE_STDCELL_LIB) SRAM_LIB_SLOW="$(SRAM_LIB_SLOW)" GATE_DIR=$(GATE_DIR) \
  CLOCK_PERIOD=$$(sed -n 's/^set clock_period //p' syn/bht.sdc) TMPDIR=/tmp

.PHONY: gate gate-tools gate-test gate-reset gate-report $(GATE_RUN)

gate-tools:
	@for tool in yosys verilator iverilog vvp timeout /usr/bin/time; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(GATE_STDCELL_LIB) $(SRAM_LIB_SLOW) $(GATE_SRAM_MODELS) $(GATE_RTL); do \
	  [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; \
	done
	@[[ "$(GATE_RUN)" != top.gate. ]] || { echo "error: $(GATE_TEST) is not in dv/tb/tests.list"; exit 1; }

# the whole reduced block, flat, in SG13G2 cells with the SRAM macros as black boxes
$(GATE_DIR)/netlist.v: $(GATE_RTL) rtl/bht_reduced.f dv/gate/synth.tcl syn/bht.sdc | gate-tools
	@mkdir -p $(@D)
	@echo "gate: yosys synthesis, log in $(@D)/synth.log"
	@$(GATE_ENV) /usr/bin/time -f '%e %M' -o $(@D)/synth.time \
	  yosys -q -l $(@D)/synth.log -c dv/gate/synth.tcl > /dev/null 2>&1 \
	  || { rm -f $@; tail -n 25 $(@D)/synth.log; echo "error: gate synthesis failed, log in $(@D)/synth.log"; exit 1; }

# the netlist in Yosys's own format, which the next step reads in a third of the memory that
# parsing the Verilog takes
$(GATE_DIR)/netlist.il: $(GATE_DIR)/netlist.v
	@echo "gate: yosys netlist read, log in $(@D)/read.log"
	@/usr/bin/time -f '%e %M' -o $(@D)/read.time \
	  yosys -q -l $(@D)/read.log -p "read_liberty -lib $(GATE_STDCELL_LIB); \
	    $(foreach lib,$(SRAM_LIB_SLOW),read_liberty -lib $(lib);) read_verilog $<; \
	    hierarchy -check -top bht_top; select bht_top; write_rtlil -selected $@" > /dev/null 2>&1 \
	  || { rm -f $@; tail -n 25 $(@D)/read.log; echo "error: gate netlist read failed, log in $(@D)/read.log"; exit 1; }

# the same netlist flat in the cells' Liberty functions, for Icarus, and mapped to simple gates,
# for Verilator
$(GATE_DIR)/netlist_flat.v: $(GATE_DIR)/netlist.il dv/gate/cells.tcl
	@echo "gate: yosys cell functions, log in $(@D)/cells.log"
	@$(GATE_ENV) /usr/bin/time -f '%e %M' -o $(@D)/cells.time \
	  yosys -q -l $(@D)/cells.log -c dv/gate/cells.tcl > /dev/null 2>&1 \
	  || { rm -f $@ $(@D)/netlist_sim.v; tail -n 25 $(@D)/cells.log; echo "error: gate cell functions failed, log in $(@D)/cells.log"; exit 1; }
	@[[ -s $(@D)/netlist_sim.v ]] || { echo "error: gate: $(@D)/netlist_sim.v not written"; exit 1; }

$(GATE_DIR)/netlist_sim.v: $(GATE_DIR)/netlist_flat.v

# the class testbench around the netlist, without the bound checkers and without coverage; the
# C++ of the netlist runs to hundreds of megabytes, so it is compiled at -O1 and without the cache
$(BUILD)/tb/gate/sim: COVERAGE_FLAGS :=
$(BUILD)/tb/gate/sim: $(GATE_DIR)/netlist_sim.v dv/gate/bht_top.sv $(GATE_TB) | gate-tools
	@echo "gate: verilator build of tb_top, log in $(@D)/build.log"
	@rm -rf $(@D) && mkdir -p $(@D)
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/verilator.time \
	  $(VERILATOR_SIM) -Wno-lint -Wno-style -DFUNCTIONAL $(REDUCED_DEFINES) \
	  rtl/bht_pkg.sv dv/gate/bht_top.sv $(GATE_DIR)/netlist_sim.v $(GATE_SRAM_MODELS) \
	  +incdir+dv/tb dv/tb/bht_tb_pkg.sv dv/tb/tb_top.sv --top-module tb_top -Mdir $(@D) -o sim \
	  > $(@D)/build.log 2>&1 \
	  || { tail -n 25 $(@D)/build.log; echo "error: gate verilator run failed, log in $(@D)/build.log"; exit 1; }
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/compile.time \
	  env MAKEFLAGS= make -j$(TOP_BUILD_JOBS) -C $(@D) -f Vtb_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  >> $(@D)/build.log 2>&1 \
	  || { rm -f $@; tail -n 25 $(@D)/build.log; echo "error: gate testbench build failed, log in $(@D)/build.log"; exit 1; }

$(eval $(call top_run_rule,gate,$(lastword $(subst ., ,$(GATE_RUN)))))

gate-test: gate-tools
	@mkdir -p $(BUILD)/test
	@$(MAKE) TEST_TIMEOUT=$(GATE_TIMEOUT) $(GATE_RUN)
	@grep -q '^PASS' $(BUILD)/test/$(GATE_RUN)

# reset from X in Icarus on the cell functions; the PDK's cell models took 13.8 GB in iverilog
gate-reset: $(GATE_DIR)/netlist_flat.v | gate-tools
	@echo "gate: icarus reset check, log in $(GATE_DIR)/reset.log"
	@/usr/bin/time -f '%e %M' -o $(GATE_DIR)/reset_build.time \
	  iverilog -g2012 -DFUNCTIONAL -s gate_reset_tb -o $(GATE_DIR)/reset.vvp \
	  dv/gate/gate_reset_tb.sv $(GATE_DIR)/netlist_flat.v $(GATE_SRAM_MODELS) \
	  > $(GATE_DIR)/reset_build.log 2>&1 \
	  || { tail -n 25 $(GATE_DIR)/reset_build.log; echo "error: icarus build failed, log in $(GATE_DIR)/reset_build.log"; exit 1; }
	@rc=0; /usr/bin/time -f '%e %M' -o $(GATE_DIR)/reset.time \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1 || rc=$$?; \
	  grep '^gate reset' $(GATE_DIR)/reset.log | tail -n 12; \
	  if [[ $$rc == 0 ]] && grep -qx 'GATE RESET PASSED' $(GATE_DIR)/reset.log; then echo "PASS   gate reset from X"; \
	  else echo "FAIL   gate reset from X (exit $$rc, see $(GATE_DIR)/reset.log)"; exit 1; fi

# cells, run times and peak memory; every figure must be found
gate-report:
	@awk '/^ +[0-9]+ +[0-9.E+]+ +cells$$/ && !cells { cells = $$1 } /Chip area/ && !area { area = $$NF } \
	  END { if (!cells) { print "error: gate: no cell count in $(GATE_DIR)/stat.txt"; exit 1 } \
	    printf "gate netlist: %s cells, %s um2 of cells\n", cells, area }' $(GATE_DIR)/stat.txt
	@for stat in cells sim; do \
	  awk -v stat=$$stat '/^ +[0-9]+ +cells$$/ && !cells { cells = $$1 } \
	    END { if (!cells) { print "error: gate: no cell count in " stat "_stat.txt"; exit 1 } \
	      printf "gate %s netlist: %s cells\n", stat, cells }' $(GATE_DIR)/$${stat}_stat.txt; \
	done
	@for step in synth read cells reset_build reset verilator compile; do \
	  [[ -s $(GATE_DIR)/$$step.time ]] || { echo "error: gate: no run time for $$step"; exit 1; }; \
	  tail -n 1 $(GATE_DIR)/$$step.time | awk -v step=$$step '{ printf "gate %s: %d s, %.1f GB\n", step, $$1, $$2 / 1048576 }'; \
	done
	@[[ -s $(BUILD)/test/$(GATE_RUN) ]] || { echo "error: gate: no result of $(GATE_RUN)"; exit 1; }
	@awk 'NR == 1 { result = $$0 } NR == 3 { printf "gate test: %s, %d s\n", result, $$1 }' $(BUILD)/test/$(GATE_RUN)

gate: gate-tools
	@$(MAKE) $(GATE_DIR)/netlist.v
	@status=0; $(MAKE) gate-test || status=1; $(MAKE) gate-reset || status=1; \
	  $(MAKE) gate-report || status=1; exit $$status
