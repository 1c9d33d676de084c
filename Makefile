SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD := build
NPROC := $(shell nproc)
TEST_TIMEOUT ?= 900

# builds as EstimatorEnable-VertexEnable words; the default build 1-1 and the
# build without the estimator 0-1 join this list once both units exist
BUILDS ?= 0-0
estimator = $(word 1,$(subst -, ,$(1)))
vertex = $(word 2,$(subst -, ,$(1)))

include syn/sram.mk

RTL := $(shell grep -v '^\s*\(#\|$$\)' rtl/bht.f)
TOOLS := verilator slang yosys timeout

# the run-once initial code is built without optimization, which saves a third
# of the compile time of tb_top
VERILATOR_SIM := verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2
SIM_ARGS := +verilator+rand+reset+2

.PHONY: ci lint elab test mutants tools rtl-files

# lint, elab and the simulations share the cores, and the test summary comes last
ci: tools rtl-files
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@status=0; \
	$(MAKE) -k -j$(NPROC) --output-sync=target $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) test-runs || status=1; \
	$(MAKE) test-summary || status=1; \
	exit $$status

tools:
	@for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done

rtl-files:
	@missing=""; \
	for file in $(RTL); do [[ -f $$file ]] || missing="$$missing $$(basename $$file .sv)"; done; \
	if [[ -n "$$missing" ]]; then echo "error: modules missing from rtl/:$$missing"; exit 1; fi

# lint

lint: $(BUILDS:%=lint-%)

lint-%: tools rtl-files
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/bht.f --top-module bht_top \
	  -GEstimatorEnable=$(call estimator,$*) -GVertexEnable=$(call vertex,$*)
	slang -q --error-limit 50 -Werror -f rtl/bht.f --top bht_top \
	  -G EstimatorEnable=$(call estimator,$*) -G VertexEnable=$(call vertex,$*)
	@echo "lint $*: clean"

# elaboration with the SRAM macros

elab: $(BUILDS:%=elab-%)

elab-%: tools rtl-files
	@mkdir -p $(BUILD)/elab
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(SRAM_VERILOG); do [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; done
	@ESTIMATOR_ENABLE=$(call estimator,$*) VERTEX_ENABLE=$(call vertex,$*) \
	  SRAM_VERILOG="$(SRAM_VERILOG)" ELAB_STAT=$(BUILD)/elab/$*.stat TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl > /dev/null 2>&1 \
	  || { tail -n 25 $(BUILD)/elab/$*.log; echo "error: elab $* failed, log in $(BUILD)/elab/$*.log"; exit 1; }
	@awk -v build=$* '/^ +[0-9]+ +cells$$/ && !cells { cells = $$1 } \
	  /^ +[0-9]+ +\$$[a-z]*dff[a-z]*$$/ { flops += $$1 } \
	  /^ +[0-9]+ +memory bits$$/ && !bits { bits = $$1 } \
	  /^ +[0-9]+ +RM_IHPSG13_/ { macros += $$1 } \
	  END { printf "elab %s: %d cells, %d flip-flop cells, %d bits in flop memories, %d SRAM macros; no latch, loop, undriven or multiply driven net\n", \
	    build, cells, flops, bits, macros }' $(BUILD)/elab/$*.stat

# tests

UNITS := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
SEEDS := 1 2 3
TOP_TESTS := $(if $(wildcard dv/tb/files.f),$(shell awk 'NF && $$1 !~ /^#/ { print NR "@" $$1 }' dv/tb/tests.list))
ONLY ?=
selected = $(if $(ONLY),$(filter $(ONLY),$(1)),$(1))

UNIT_RUNS := $(foreach unit,$(call selected,$(UNITS)),$(foreach seed,$(SEEDS),unit.$(unit).$(seed)))
TOP_RUNS := $(foreach build,$(BUILDS),$(foreach test,$(TOP_TESTS),\
  $(if $(call selected,$(lastword $(subst @, ,$(test)))),top.$(build).$(firstword $(subst @, ,$(test))))))
RUNS := $(UNIT_RUNS) $(TOP_RUNS)

# run_sim,name,test,binary,args: writes one result line (PASS, FAIL, SKIP, KNOWN
# or BUILD), then the word the mutant runner reads (pass, fail, skip, timeout, build)
define run_sim
	log=$(BUILD)/test/$@.log; \
	if [[ ! -x $(3) ]]; then result=BUILD; kind=build; \
	else \
	  rc=0; timeout $(TEST_TIMEOUT) $(3) $(4) > $$log 2>&1 || rc=$$?; \
	  if [[ $$rc == 0 ]] && grep -qx 'TEST PASSED' $$log; then result=PASS; kind=pass; \
	  elif [[ $$rc == 0 ]] && grep -qx 'TEST SKIPPED' $$log; then result=SKIP; kind=skip; \
	  elif [[ $$rc == 124 ]]; then result=FAIL; kind=timeout; \
	  else result=FAIL; kind=fail; fi; \
	fi; \
	note=""; \
	if awk -v name="$(2)" '$$1 == name { found = 1 } END { exit !found }' dv/known_issues.list 2> /dev/null; then \
	  if [[ $$result == PASS ]]; then note=" (listed in dv/known_issues.list, now passes)"; \
	  else result=KNOWN; note=" (listed in dv/known_issues.list)"; fi; \
	elif [[ $$kind == build ]]; then note=" (build failed, see $(dir $(3))build.log)"; \
	elif [[ $$kind == fail || $$kind == timeout ]]; then note=" ($$kind, see $$log)"; fi; \
	printf '%-6s %s%s\n' $$result "$(1)" "$$note" | tee $(BUILD)/test/$@; \
	echo $$kind >> $(BUILD)/test/$@
endef

define unit_rules
$(BUILD)/unit/$(1)/sim: FORCE
	@mkdir -p $$(@D)
	@$(VERILATOR_SIM) --build-jobs 2 -f dv/unit/$(1)/files.f --top-module tb_$(1) \
	  -Mdir $$(@D) -o sim > $$(@D)/build.log 2>&1 || rm -f $$@

$(foreach seed,$(SEEDS),unit.$(1).$(seed)): unit.$(1).%: $(BUILD)/unit/$(1)/sim
	@$$(call run_sim,$(1) seed $$*,$(1),$$<,+verilator+seed+$$* $(SIM_ARGS))
endef

# module inlining is off for tb_top, so the eight sectors share one copy of
# their code, which nearly halves the C++ that has to be compiled
define top_rules
$(BUILD)/tb/$(1)/sim: FORCE
	@mkdir -p $$(@D)
	@$(VERILATOR_SIM) -fno-inline --build-jobs $(NPROC) -f dv/tb/files.f --top-module tb_top \
	  -GEstimatorEnable=$(call estimator,$(1)) -GVertexEnable=$(call vertex,$(1)) \
	  -Mdir $$(@D) -o sim > $$(@D)/build.log 2>&1 || rm -f $$@
endef

# line number of dv/tb/tests.list: test name, seed, plusargs
define top_run_rule
top.$(1).$(2): $(BUILD)/tb/$(1)/sim
	@set -- $$$$(sed -n '$(2)p' dv/tb/tests.list); test=$$$$1; seed=$$$$2; shift 2; \
	$$(call run_sim,top $(1) $$$$test seed $$$$seed,$$$$test,$$<,+TEST=$$$$test +verilator+seed+$$$$seed $(SIM_ARGS) $$$$*)
endef

$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))
$(foreach build,$(BUILDS),$(eval $(call top_rules,$(build))))
$(foreach run,$(TOP_RUNS),$(eval $(call top_run_rule,$(word 2,$(subst ., ,$(run))),$(word 3,$(subst ., ,$(run))))))

.PHONY: FORCE $(RUNS) test-runs test-summary
FORCE:

test-runs: $(RUNS)

test: tools
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@$(MAKE) -j$(NPROC) test-runs || true
	@$(MAKE) test-summary

test-summary:
	@[[ -n "$(strip $(RUNS))" ]] || { echo "error: no testbench found in dv/unit or dv/tb"; exit 1; }
	@cd $(BUILD)/test && for run in $(RUNS); do head -n 1 $$run 2> /dev/null || echo "FAIL $$run"; done \
	  | awk '{ n[$$1]++ } \
	  END { printf "%d passed, %d failed", n["PASS"], n["FAIL"] + n["BUILD"]; \
	    if (n["KNOWN"] + n["SKIP"]) printf ", %d skipped", n["KNOWN"] + n["SKIP"]; printf "\n"; \
	    exit (n["FAIL"] + n["BUILD"] > 0) }'

# mutants

mutants: tools
	@dv/mutants/run.sh
