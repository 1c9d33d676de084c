# synthesis and timing of every unit on its own, outside make ci;
# SYNTH_BUILD is an EstimatorEnable-VertexEnable word
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
SYNTH_BUILD ?= 1-1

ifndef SRAM_MACROS
include syn/sram.mk
endif

STDCELL_LIB_SLOW := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_RTL := $(shell grep -v '^\s*\(#\|$$\)' rtl/bht.f)
SYNTH_OUT := $(BUILD)/synth/$(SYNTH_BUILD)
synth_estimator := $(word 1,$(subst -, ,$(SYNTH_BUILD)))
synth_vertex := $(word 2,$(subst -, ,$(SYNTH_BUILD)))

# the units of bht_top, with the parameters and the number of copies it gives
# them; the copies of bht_geom and of the track units differ only in the
# index they compare or forward, so copy 0 stands for all
SYNTH_UNITS := bht_reset_sync bht_ingress bht_schedule bht_geom bht_distributor bht_sector \
  $(if $(filter 1,$(synth_estimator)),bht_estimator,bht_track_line) bht_merger \
  $(if $(filter 1,$(synth_vertex)),bht_vertex) bht_egress bht_regfile
export copies_bht_geom := 9
export copies_bht_sector := 8
export copies_bht_estimator := 4
export copies_bht_track_line := 4
params_bht_schedule := EstimatorEnable=$(synth_estimator)
params_bht_geom := PairIndex=0
params_bht_estimator := PipeIndex=0
params_bht_track_line := PipeIndex=0
params_bht_egress := VertexEnable=$(synth_vertex)
params_bht_regfile := EstimatorEnable=$(synth_estimator) VertexEnable=$(synth_vertex)

synth_env = SYNTH_UNIT=$(1) SYNTH_PARAMS="$(params_$(1))" SYNTH_DIR=$(SYNTH_OUT)/$(1) \
  STDCELL_LIB=$(STDCELL_LIB_SLOW) SRAM_LIB_SLOW="$(SRAM_LIB_SLOW)" SRAM_LEF="$(SRAM_LEF)" \
  SDC_FILE=syn/bht.sdc CLOCK_PERIOD=$$(sed -n 's/^set clock_period //p' syn/bht.sdc) TMPDIR=/tmp

.PHONY: synth synth-unit synth-tools synth-report $(SYNTH_UNITS:%=synth.%)

synth-tools:
	@for tool in yosys openroad /usr/bin/time jq; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(STDCELL_LIB_SLOW) $(SRAM_LIB_SLOW) $(SRAM_LEF) $(SYNTH_RTL); do \
	  [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; \
	done

# one unit: cells, then timing
$(SYNTH_OUT)/%/netlist.v: $(SYNTH_RTL) syn/synth.tcl syn/bht.sdc | synth-tools
	@mkdir -p $(@D)
	@echo "synth $(SYNTH_BUILD) $*: yosys, log in $(@D)/synth.log"
	@$(call synth_env,$*) /usr/bin/time -f '%e %M' -o $(@D)/synth.time \
	  yosys -q -l $(@D)/synth.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { rm -f $@; tail -n 25 $(@D)/synth.log; echo "error: synth $* failed, log in $(@D)/synth.log"; exit 1; }

$(SYNTH_OUT)/%/timing.txt: $(SYNTH_OUT)/%/netlist.v syn/sta.tcl syn/bht.sdc
	@echo "synth $(SYNTH_BUILD) $*: openroad, log in $(@D)/sta.log"
	@rm -f $@
	@$(call synth_env,$*) /usr/bin/time -f '%e %M' -o $(@D)/sta.time \
	  openroad -no_init -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1 \
	  || { rm -f $@; tail -n 25 $(@D)/sta.log; echo "error: timing $* failed, log in $(@D)/sta.log"; exit 1; }

# the netlist stays for later timing runs
.PRECIOUS: $(SYNTH_OUT)/%/netlist.v

$(SYNTH_UNITS:%=synth.%): synth.%: $(SYNTH_OUT)/%/timing.txt

# make synth-unit UNIT=<module> maps and times any module with its defaults
synth-unit:
	@[[ -n "$(UNIT)" ]] || { echo "error: UNIT is not set"; exit 1; }
	@$(MAKE) $(SYNTH_OUT)/$(UNIT)/timing.txt
	@$(MAKE) synth-report SYNTH_UNITS=$(UNIT)

synth: $(SYNTH_UNITS:%=synth.%)
	@$(MAKE) synth-report

# one row per unit and per module inside it, figures of one copy, and one
# line of timing per unit; every figure must be found
synth-report:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  name=copies_$$unit; copies=$${!name:-1}; \
	  jq -r --arg unit $$unit --argjson copies $$copies -f syn/stat.jq $(SYNTH_OUT)/$$unit/stat.json \
	    || { echo "error: synth $$unit: no statistics in $(SYNTH_OUT)/$$unit/stat.json"; status=1; }; \
	done > $(SYNTH_OUT)/area.txt; \
	awk 'BEGIN { printf "%-20s %6s %9s %8s %11s\n", "module", "copies", "cells", "flops", "area (um2)" } \
	  { printf "%-20s %6s %9d %8d %11d\n", (/^ / ? "  " : "") $$1, $$2, $$3, $$4, $$5 } \
	  !/^ / { cells += $$2 * $$3; flops += $$2 * $$4; area += $$2 * $$5 } \
	  END { printf "%-20s %6s %9d %8d %11d\n", "all units", "", cells, flops, area }' $(SYNTH_OUT)/area.txt; \
	printf '\n%-20s %14s %12s %12s\n' unit "protected bits" "kept flops" "left flops"; \
	for unit in $(SYNTH_UNITS); do \
	  dir=$(SYNTH_OUT)/$$unit; \
	  awk -v unit=$$unit 'FILENAME ~ /tmr_bits.txt$$/ && $$2 == "objects." { bits = $$1 } \
	    FILENAME ~ /tmr_kept.txt$$/ && $$2 == "objects." { kept = $$1 } \
	    FILENAME ~ /tmr_flops.txt$$/ && $$2 == "objects." { flops = $$1 } \
	    END { if (bits == "" || kept == "" || flops == "") { print "error: synth " unit ": no count of protected flops"; exit 1 } \
	      printf "%-20s %14d %12d %12d\n", unit, bits, kept, flops; \
	      if (kept < 3 * bits || flops != kept) { print "error: synth " unit ": not three flops for every protected bit"; exit 1 } }' \
	    $$dir/tmr_bits.txt $$dir/tmr_kept.txt $$dir/tmr_flops.txt || status=1; \
	done; \
	printf '\n%-20s %7s %7s %7s %7s %7s %10s %12s %12s\n' unit setup hold reg2reg in2reg reg2out \
	  "registered" "yosys s GB" "openroad s GB"; \
	for unit in $(SYNTH_UNITS); do \
	  dir=$(SYNTH_OUT)/$$unit; \
	  awk -v unit=$$unit 'FILENAME ~ /synth.time$$/ { synth = sprintf("%5d %4.1f", $$1, $$2 / 1048576) } \
	    FILENAME ~ /sta.time$$/ { sta = sprintf("%5d %4.1f", $$1, $$2 / 1048576) } \
	    $$1 == "setup" { setup = $$2 } $$1 == "hold" { hold = $$2 } \
	    $$1 == "group" { group[$$2] = $$3 } $$1 == "outputs" { outputs = $$6 " of " $$2 } \
	    END { if (setup == "" || hold == "" || outputs == "" || synth == "" || sta == "") { \
	        print "error: timing " unit ": a report line is missing"; exit 1 } \
	      printf "%-20s %7s %7s %7s %7s %7s %10s %12s %12s\n", unit, setup, hold, group["reg2reg"], \
	        group["in2reg"], group["reg2out"], outputs, synth, sta; \
	      if (setup < 0) { print "error: timing " unit ": setup is not met"; exit 1 } }' \
	    $$dir/synth.time $$dir/sta.time $$dir/timing.txt \
	    || status=1; \
	done; \
	printf '\n%-20s %9s %9s %9s\n' unit recovery removal "reset apb"; \
	for unit in $(SYNTH_UNITS); do \
	  awk -v unit=$$unit 'function slack(value) { return value ~ /^-?[0-9.]+$$/ } \
	    $$1 == "reset" { reset[$$2] = $$3 } \
	    END { if (!("input" in reset)) { print "error: timing " unit ": no reset lines"; exit 1 } \
	      printf "%-20s %9s %9s %9s\n", unit, reset["recovery"], reset["removal"], \
	        ("apb" in reset) ? reset["apb"] : "-"; \
	      if (reset["input"] == "rst_ni" && unit != "bht_reset_sync" \
	          && !(slack(reset["recovery"]) && slack(reset["removal"]))) { \
	        print "error: timing " unit ": rst_ni has no recovery or removal check"; exit 1 } \
	      if (reset["apb"] == "none") { print "error: timing " unit ": no path from rst_ni to the APB outputs"; exit 1 } \
	      for (check in reset) if (slack(reset[check]) && reset[check] < 0) { \
	        print "error: timing " unit ": negative " check " slack of the reset"; exit 1 } }' \
	    $(SYNTH_OUT)/$$unit/timing.txt || status=1; \
	done; \
	exit $$status
