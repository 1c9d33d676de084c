# full-size synthesis to the SG13G2 cells and setup timing at the slow corner,
# outside make ci; SYNTH_BUILD is an EstimatorEnable-VertexEnable word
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
SYNTH_ENV = ESTIMATOR_ENABLE=$(word 1,$(subst -, ,$(SYNTH_BUILD))) \
  VERTEX_ENABLE=$(word 2,$(subst -, ,$(SYNTH_BUILD))) \
  STDCELL_LIB=$(STDCELL_LIB_SLOW) SRAM_LIB_SLOW="$(SRAM_LIB_SLOW)" \
  SDC_FILE=syn/bht.sdc SYNTH_DIR=$(SYNTH_OUT) TMPDIR=/tmp

.PHONY: synth synth-tools synth-report

synth-tools:
	@for tool in yosys sta /usr/bin/time; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(STDCELL_LIB_SLOW) $(SRAM_LIB_SLOW) $(SYNTH_RTL); do \
	  [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; \
	done

# run_yosys,stage: one stage of syn/synth.tcl, timed
define run_yosys
	@echo "synth $(SYNTH_BUILD): $(1), log in $(SYNTH_OUT)/$(1).log"
	@$(SYNTH_ENV) SYNTH_STAGE=$(1) /usr/bin/time -f '%e %M' -o $(SYNTH_OUT)/$(1).time \
	  yosys -q -l $(SYNTH_OUT)/$(1).log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { tail -n 25 $(SYNTH_OUT)/$(1).log; echo "error: synth $(SYNTH_BUILD) $(1) failed, log in $(SYNTH_OUT)/$(1).log"; exit 1; }
endef

# an interrupted run restarts from the last stage that finished
$(SYNTH_OUT)/coarse.il: $(SYNTH_RTL) syn/synth.tcl | synth-tools
	@mkdir -p $(SYNTH_OUT)
	@rm -f $(SYNTH_OUT)/*.time
	$(call run_yosys,coarse)

# abc takes the clock period from the sdc
$(SYNTH_OUT)/bht_top.v: $(SYNTH_OUT)/coarse.il syn/bht.sdc
	$(call run_yosys,map)

$(SYNTH_OUT)/timing.txt: $(SYNTH_OUT)/bht_top.v syn/sta.tcl syn/bht.sdc
	@echo "synth $(SYNTH_BUILD): sta, log in $(SYNTH_OUT)/sta.log"
	@rm -f $@
	@$(SYNTH_ENV) /usr/bin/time -f '%e %M' -o $(SYNTH_OUT)/sta.time \
	  sta -no_splash -exit syn/sta.tcl > $(SYNTH_OUT)/sta.log 2>&1 \
	  || { tail -n 25 $(SYNTH_OUT)/sta.log; echo "error: sta $(SYNTH_BUILD) failed, log in $(SYNTH_OUT)/sta.log"; exit 1; }

synth: synth-report

# every figure must be found, or the target fails
synth-report: $(SYNTH_OUT)/timing.txt
	@awk -v build=$(SYNTH_BUILD) \
	  'FILENAME ~ /stat.txt$$/ && /^=== design hierarchy ===/ { top = 1 } \
	  FILENAME ~ /stat.txt$$/ && top && /^ +[0-9.E+]+ +[0-9.E+-]+ +cells$$/ && !cells { cells = $$1 + 0; area = $$2 + 0 } \
	  FILENAME ~ /stat.txt$$/ && top && /^ +[0-9.E+]+ +[0-9.E+-]+ +sg13g2_(s?df|dll)[a-z0-9_]*$$/ { flops += $$1 } \
	  FILENAME ~ /stat.txt$$/ && top && /^ +[0-9.E+]+ +[0-9.E+-]+ +RM_IHPSG13_/ { macros += $$1 } \
	  FILENAME ~ /(coarse|map).time$$/ { synth_s += $$1; if ($$2 > synth_kb) synth_kb = $$2; stages++ } \
	  FILENAME ~ /sta.time$$/ { sta_s = $$1; sta_kb = $$2 } \
	  FILENAME ~ /timing.txt$$/ && $$1 == "wns" { wns = $$2; have_wns = 1 } \
	  FILENAME ~ /timing.txt$$/ && $$1 == "tns" { tns = $$2; have_tns = 1 } \
	  FILENAME ~ /timing.txt$$/ && $$1 == "path" { paths[++count] = $$0 } \
	  FILENAME ~ /timing.txt$$/ && $$1 ~ /^(trees|failing|critical|unit)$$/ { notes[++note_count] = $$0 } \
	  END { \
	    if (!cells || !flops || !macros || !have_wns || !have_tns || !count || sta_s == "") { \
	      print "error: synth " build ": a report section is missing"; exit 1 } \
	    printf "synth %s: %d cells, %d flops, %d SRAM macros, %.0f um2 of standard cells\n", \
	      build, cells, flops, macros, area; \
	    if (stages == 2) \
	      printf "synth %s: yosys %.0f min and %.1f GB, sta %.1f min and %.1f GB\n", \
	        build, synth_s / 60, synth_kb / 1048576, sta_s / 60, sta_kb / 1048576; \
	    else printf "synth %s: resumed run, yosys time not measured\n", build; \
	    printf "timing %s at the slow corner: WNS %s ns, TNS %s ns\n", build, wns, tns; \
	    for (i = 1; i <= count; i++) print paths[i]; \
	    for (i = 1; i <= note_count; i++) print notes[i]; \
	    if (wns < 0) { print "error: timing " build " is not met"; exit 1 } }' \
	  $(SYNTH_OUT)/stat.txt $(wildcard $(SYNTH_OUT)/coarse.time $(SYNTH_OUT)/map.time) \
	  $(SYNTH_OUT)/sta.time $(SYNTH_OUT)/timing.txt
