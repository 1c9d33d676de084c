SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD := build
NPROC := $(shell nproc)
TEST_TIMEOUT ?= 900

# builds as EstimatorEnable-VertexEnable words, the default build first; lint
# and elab also take the word reduced, the default build at the reduced size
BUILDS ?= 1-1 0-1 1-0 0-0
estimator = $(if $(filter reduced,$(1)),1,$(word 1,$(subst -, ,$(1))))
vertex = $(if $(filter reduced,$(1)),1,$(word 2,$(subst -, ,$(1))))
file_list = $(if $(filter reduced,$(1)),rtl/bht_reduced.f,rtl/bht.f)

include syn/sram.mk

RTL := $(shell grep -v '^\s*\(#\|$$\)' rtl/bht.f)
TOOLS := verilator verilator_coverage slang yosys eqy sby timeout ccache

# the compiler cache lies in the build folder, and the changed copies of the
# mutants, built below it, take the cache of the build that started them; in
# depend mode the cache reads the includes from the compiler's dependency files,
# so a miss costs no extra preprocessor run
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_DEPEND ?= 1
export CCACHE_DIR CCACHE_BASEDIR CCACHE_DEPEND

# every testbench is built with line, branch and cover point counters, so
# make test and make coverage share one build and one run of each test
COVERAGE_FLAGS ?= --coverage-line --coverage-user
VERILATOR_SIM = verilator --main --exe --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique $(COVERAGE_FLAGS)
SIM_ARGS := +verilator+rand+reset+2

# with coverage counters gcc -O2 takes minutes for each file of the
# associator, and -O1 builds tb_top about five times faster
SIM_OPT := $(if $(COVERAGE_FLAGS),-O1,-O2)

# sim_build,dir,top,jobs,options: the C++ is compiled after Verilator has
# exited, which frees its memory for the compilers, and by a make of its own,
# which would otherwise take job slots from this one; the run-once initial code
# is built without optimization, which saves a third of the compile time of tb_top
define sim_build
	@mkdir -p $(1)
	@$(VERILATOR_SIM) $(4) --top-module $(2) -Mdir $(1) -o sim > $(1)/build.log 2>&1 \
	  && MAKEFLAGS= make -j$(3) -C $(1) -f V$(2).mk OBJCACHE=ccache OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SIM_OPT) \
	    >> $(1)/build.log 2>&1 \
	  || rm -f $(1)/sim
endef

.PHONY: ci lint elab test coverage formal mutants tools rtl-files

# lint, elab, the simulations, the proofs and the mutants share the cores, the
# long elaboration and testbench builds start first, and the mutants fill the
# cores at the end; the coverage report is made as soon as the last test has
# run and is printed after the mutant table, before the test summary
ci: tools rtl-files
	@rm -rf $(BUILD)/test $(BUILD)/coverage $(BUILD)/mutants && mkdir -p $(BUILD)/test $(BUILD)/coverage
	@status=0; \
	$(MAKE) -k -j$(NPROC) --output-sync=target CHECKED=1 $(BUILDS:%=elab-%) test-runs $(BUILDS:%=lint-%) \
	  elab-reduced lint-reduced formal-runs coverage-saved mutant-runs || status=1; \
	$(MAKE) mutant-summary || status=1; \
	if [[ -f $(BUILD)/coverage/report.rc ]]; then \
	  cat $(BUILD)/coverage/report.txt; [[ $$(cat $(BUILD)/coverage/report.rc) == 0 ]] || status=1; \
	else echo "error: the coverage report was not made"; status=1; fi; \
	$(MAKE) test-summary SUMMARY_RUNS="$(RUNS) $(FORMAL_RUNS)" || status=1; \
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

# ci checks the tools once, so that elab and lint start at once
CHECKS := $(if $(CHECKED),,tools rtl-files)

# Verilator orders the whole design of each build, so a combinational loop
# that runs through several units fails lint as UNOPTFLAT
lint-%: $(CHECKS)
	verilator --lint-only -Wall rtl/lint.vlt -f $(call file_list,$*) --top-module bht_top \
	  -GEstimatorEnable=$(call estimator,$*) -GVertexEnable=$(call vertex,$*)
	slang -q --error-limit 50 -Werror -f $(call file_list,$*) --top bht_top \
	  -G EstimatorEnable=$(call estimator,$*) -G VertexEnable=$(call vertex,$*)
	@echo "lint $*: clean"

# elaboration with the SRAM macros

elab: $(BUILDS:%=elab-%) elab-reduced

# every module instance of a build is checked in its own right, without
# flattening; the builds without the estimator or the histogrammer only change
# the units below bht_top that take an enable parameter (schedule, estimator or
# track line, register file, egress), so they read the other units as black
# boxes, whose bodies elab-1-1 has checked with the same parameters; the
# reduced size is elaborated flat, so that a loop through several units fails
# there too and the input cone of the geometry table macros can be followed
# from unit to unit
ELAB_SHARED := bht_reset_sync bht_ingress bht_geom bht_distributor bht_sector bht_estimator bht_merger bht_vertex
elab_flat = $(filter reduced,$(1))
elab_blackbox = $(if $(filter 1-1 reduced,$(1)),,$(ELAB_SHARED))

$(filter-out elab-1-1,$(BUILDS:%=elab-%)): elab-1-1

elab-%: $(CHECKS)
	@mkdir -p $(BUILD)/elab
	@[[ -n "$(PDK_ROOT)" ]] || { echo "error: PDK_ROOT is not set"; exit 1; }
	@for file in $(SRAM_VERILOG); do [[ -f $$file ]] || { echo "error: $$file not found"; exit 1; }; done
	@ESTIMATOR_ENABLE=$(call estimator,$*) VERTEX_ENABLE=$(call vertex,$*) \
	  ELAB_FILE_LIST=$(call file_list,$*) $(if $(call elab_flat,$*),ELAB_FLAT=1) \
	  ELAB_BLACKBOX="$(call elab_blackbox,$*)" \
	  SRAM_VERILOG="$(SRAM_VERILOG)" ELAB_STAT=$(BUILD)/elab/$*.stat TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl > /dev/null 2>&1 \
	  || { sed -n '/^ERROR:/,$$p' $(BUILD)/elab/$*.log | grep . || tail -n 25 $(BUILD)/elab/$*.log; \
	    echo "error: elab $* failed, log in $(BUILD)/elab/$*.log"; exit 1; }
	@awk -v build=$* -v flat="$(call elab_flat,$*)" -v shared="$(words $(call elab_blackbox,$*))" \
	  -v results="$$(sed -n 's/^elab result: //p' $(BUILD)/elab/$*.log)" \
	  '/^=== .* ===$$/ && !/design hierarchy/ { modules++ } \
	  /^=== design hierarchy ===/ { top = 1 } \
	  (top || flat) && /^ +[0-9]+ +cells$$/ && !cells { cells = $$1 } \
	  END { if (!cells) { printf "error: elab %s: no cell count\n", build; exit 1 } \
	    count = results == "" ? 0 : split(results, result, "\n"); \
	    if (flat && count != 3) { printf "error: elab %s: %d of the 3 results of the table and reset checks\n", build, count; exit 1 } \
	    printf "elab %s: %s%d cells%s; no latch, loop, undriven or multiply driven net\n", build, \
	      flat ? "" : modules " modules, ", cells, flat ? ", flat" : shared ? ", " shared " shared units as black boxes" : ""; \
	    for (line = 1; line <= count; line++) printf "elab %s: %s\n", build, result[line] }' \
	  $(BUILD)/elab/$*.stat

# tests

UNITS := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
SEEDS := 1 2 3
TOP_TESTS := $(if $(wildcard dv/tb/files.f),$(shell awk 'NF && $$1 !~ /^#/ { print NR "@" $$1 }' dv/tb/tests.list))
ONLY ?=
selected = $(if $(ONLY),$(filter $(ONLY),$(1)),$(1))

UNIT_RUNS := $(foreach unit,$(call selected,$(UNITS)),$(foreach seed,$(SEEDS),unit.$(unit).$(seed)))

# the builds without the estimator or the histogrammer run the main path
# (smoke to efficiency) and the tests whose tracks, qualities, counters, flags,
# BUILD register or skips the omission changes; the default build runs every test
OMISSION_TESTS := smoke random full_occupancy latency efficiency \
  counters apb config_traffic dup_sweep dup_quality_first dup_chain merger_fit_reject merger_full_event fit_residual_cut fit_chi2 \
  vertex vertex_cases vertex_config
build_tests = $(if $(filter 1-1,$(1)),$(TOP_TESTS),\
  $(foreach test,$(TOP_TESTS),$(if $(filter $(lastword $(subst @, ,$(test))),$(OMISSION_TESTS)),$(test))))

TOP_RUNS := $(foreach build,$(BUILDS),$(foreach test,$(call build_tests,$(build)),\
  $(if $(call selected,$(lastword $(subst @, ,$(test)))),top.$(build).$(firstword $(subst @, ,$(test))))))
# top-level runs first, so that the long testbench builds start first
RUNS := $(TOP_RUNS) $(UNIT_RUNS)

# the unit testbenches do not depend on the build, the top-level testbench is
# built once per build
UNIT_BUILD_JOBS ?= 2
TOP_BUILDS_AT_ONCE := $(if $(filter 1,$(words $(BUILDS))),1,2)
TOP_BUILD_JOBS := $(shell echo $$(( $(NPROC) / $(TOP_BUILDS_AT_ONCE) > 0 ? $(NPROC) / $(TOP_BUILDS_AT_ONCE) : 1 )))

# run_sim,name,test,binary,args: writes one result line (PASS, FAIL, SKIP, KNOWN
# or BUILD), the outcome (pass, fail, skip, timeout, build) and the seconds the
# run took, which set the time limit of the mutants, and keeps the coverage
# counts of the run; a top-level test is named test@build, and a line of
# dv/known_issues.list names either form
define run_sim
	log=$(BUILD)/test/$@.log; \
	SECONDS=0; \
	if [[ ! -x $(3) ]]; then result=BUILD; kind=build; \
	else \
	  rc=0; timeout $(TEST_TIMEOUT) $(3) $(4) $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(BUILD)/coverage/$@.dat) \
	    > $$log 2>&1 || rc=$$?; \
	  if [[ $$rc == 0 ]] && grep -qx 'TEST PASSED' $$log; then result=PASS; kind=pass; \
	  elif [[ $$rc == 0 ]] && grep -qx 'TEST SKIPPED' $$log; then result=SKIP; kind=skip; \
	  elif [[ $$rc == 124 ]]; then result=FAIL; kind=timeout; \
	  else result=FAIL; kind=fail; fi; \
	fi; \
	note=""; \
	if awk -v name="$(2)" 'BEGIN { split(name, part, "@") } $$1 == name || $$1 == part[1] { found = 1 } \
	  END { exit !found }' dv/known_issues.list 2> /dev/null; then \
	  if [[ $$result == PASS ]]; then note=" (listed in dv/known_issues.list, now passes)"; \
	  else result=KNOWN; note=" (listed in dv/known_issues.list)"; fi; \
	elif [[ $$kind == build ]]; then note=" (build failed, see $(dir $(3))build.log)"; \
	elif [[ $$kind == fail || $$kind == timeout ]]; then note=" ($$kind, see $$log)"; fi; \
	printf '%-6s %s%s\n' $$result "$(1)" "$$note" | tee $(BUILD)/test/$@; \
	printf '%s\n%s\n' $$kind $$SECONDS >> $(BUILD)/test/$@
endef

# a unit testbench keeps each module in its own C++ class and leaves out the
# dfg optimization, whose temporaries are numbered across the whole design;
# the C++ of a mutant's copy then differs only in its changed module, and the
# compiler cache supplies the rest
define unit_rules
$(BUILD)/unit/$(1)/sim: FORCE
	$$(call sim_build,$$(@D),tb_$(1),$(UNIT_BUILD_JOBS),-fno-inline -fno-dfg -f dv/unit/$(1)/files.f)

$(foreach seed,$(SEEDS),unit.$(1).$(seed)): unit.$(1).%: $(BUILD)/unit/$(1)/sim
	@$$(call run_sim,$(1) seed $$*,$(1),$$<,+verilator+seed+$$* $(SIM_ARGS))
endef

# module inlining is off for tb_top, so the eight sectors share one copy of
# their code, which nearly halves the C++ that has to be compiled; every C++
# file of tb_top loads a precompiled header of about 120 MB, which costs
# about as much as compiling a small class, so the six hundred files are
# concatenated into a few dozen
TOP_OUTPUT_GROUPS ?= 32
define top_rules
$(BUILD)/tb/$(1)/sim: FORCE
	$$(call sim_build,$$(@D),tb_top,$(TOP_BUILD_JOBS),-fno-inline --output-groups $(TOP_OUTPUT_GROUPS) -f dv/tb/files.f \
	  -GEstimatorEnable=$(call estimator,$(1)) -GVertexEnable=$(call vertex,$(1)))
endef

# line number of dv/tb/tests.list: test name, seed, plusargs
define top_run_rule
top.$(1).$(2): $(BUILD)/tb/$(1)/sim
	@set -- $$$$(sed -n '$(2)p' dv/tb/tests.list); test=$$$$1; seed=$$$$2; shift 2; \
	$$(call run_sim,top $(1) $$$$test seed $$$$seed,$$$$test@$(1),$$<,+TEST=$$$$test +verilator+seed+$$$$seed $(SIM_ARGS) $$$$*)
endef

$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))
$(foreach build,$(BUILDS),$(eval $(call top_rules,$(build))))

# Verilator takes up to 3 GB per testbench build, and an elaboration runs
# beside them, so only two testbench builds run at a time
$(foreach pair,$(filter-out :%,$(join $(wordlist 3,$(words $(BUILDS)),$(BUILDS)),$(addprefix :,$(BUILDS)))),\
  $(eval $(BUILD)/tb/$(firstword $(subst :, ,$(pair)))/sim: | $(BUILD)/tb/$(lastword $(subst :, ,$(pair)))/sim))
$(foreach run,$(TOP_RUNS),$(eval $(call top_run_rule,$(word 2,$(subst ., ,$(run))),$(word 3,$(subst ., ,$(run))))))

.PHONY: FORCE $(RUNS) test-runs test-summary
FORCE:

test-runs: $(RUNS)

test: tools
	@rm -rf $(BUILD)/test $(BUILD)/coverage && mkdir -p $(BUILD)/test $(BUILD)/coverage
	@$(MAKE) -j$(NPROC) test-runs || true
	@$(MAKE) test-summary

# a misspelt name in OMISSION_TESTS would quietly drop a test from three builds
SUMMARY_RUNS ?= $(RUNS)
test-summary:
	@[[ -n "$(strip $(RUNS))" ]] || { echo "error: no testbench found in dv/unit or dv/tb"; exit 1; }
	@unknown="$(filter-out $(foreach test,$(TOP_TESTS),$(lastword $(subst @, ,$(test)))),$(OMISSION_TESTS))"; \
	  [[ -z "$$unknown" ]] || { echo "error: OMISSION_TESTS names tests not in dv/tb/tests.list: $$unknown"; exit 1; }
	@cd $(BUILD)/test && for run in $(SUMMARY_RUNS); do head -n 1 $$run 2> /dev/null || echo "FAIL $$run"; done \
	  | awk '{ n[$$1]++ } \
	  END { printf "%d passed, %d failed", n["PASS"], n["FAIL"] + n["BUILD"]; \
	    if (n["KNOWN"] + n["SKIP"]) printf ", %d skipped", n["KNOWN"] + n["SKIP"]; printf "\n"; \
	    exit (n["FAIL"] + n["BUILD"] > 0) }'

# coverage of rtl/ over every unit and top-level run of make test

.PHONY: coverage-report
coverage: tools
	@rm -rf $(BUILD)/test $(BUILD)/coverage && mkdir -p $(BUILD)/test $(BUILD)/coverage
	@$(MAKE) -j$(NPROC) test-runs || true
	@$(MAKE) coverage-report

coverage-report:
	@[[ -n "$(COVERAGE_FLAGS)" ]] || { echo "error: the testbenches were built without coverage"; exit 1; }
	@dv/coverage/report.sh $(BUILD)/coverage $(RUNS)

# make ci keeps the report and its exit code for later
.PHONY: coverage-saved
coverage-saved: test-runs
	@rc=0; $(MAKE) coverage-report > $(BUILD)/coverage/report.txt 2>&1 || rc=$$?; \
	echo $$rc > $(BUILD)/coverage/report.rc

# proofs, counted with the tests; dv/formal/formal.mk names them in FORMAL_RUNS
# and each writes a result in $(BUILD)/test as run_sim does

include dv/formal/formal.mk

.PHONY: $(FORMAL_RUNS) formal-runs
formal-runs: $(FORMAL_RUNS)

formal: tools
	@[[ -n "$(strip $(FORMAL_RUNS))" ]] || { echo "error: no proof named in FORMAL_RUNS"; exit 1; }
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@$(MAKE) -k -j$(NPROC) formal-runs || true
	@$(MAKE) test-summary SUMMARY_RUNS="$(FORMAL_RUNS)"

# mutants, each against its own unit testbench once that unit's tests pass

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS := $(shell awk -F '\t' 'NR > 2 && $$1 ~ /^M[0-9]+$$/ { print $$1 "@" $$6 }' $(MUTANT_TABLE))
MUTANTS ?= $(foreach row,$(MUTANT_ROWS),$(firstword $(subst @, ,$(row))))
MUTANT_RUNS := $(MUTANTS:%=mutant.%)
MUTANT_ENV := BUILD=$(BUILD) SEEDS="$(SEEDS)" SIM_ARGS="$(SIM_ARGS)"

define mutant_rule
mutant.$(1): $(if $(wildcard dv/unit/$(2)/files.f),$(foreach seed,$(SEEDS),unit.$(2).$(seed)))
	@$(MUTANT_ENV) dv/mutants/run.sh one $(1)
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(firstword $(subst @, ,$(row))),$(lastword $(subst @, ,$(row))))))

.PHONY: $(MUTANT_RUNS) mutant-runs mutant-summary
mutant-runs: $(MUTANT_RUNS)

mutant-summary:
	@$(MUTANT_ENV) dv/mutants/run.sh summary $(MUTANTS)

mutants: tools
	@rm -rf $(BUILD)/mutants && mkdir -p $(BUILD)/test $(BUILD)/coverage
	@$(MAKE) -k -j$(NPROC) --output-sync=target mutant-runs || true
	@$(MAKE) mutant-summary

include syn/synth.mk
include dv/gate/gate.mk
include syn/pnr/pnr.mk
