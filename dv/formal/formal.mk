# formal proofs at small sizes, and the deliberate test bugs that each must catch

FORMAL_TIMEOUT ?= 900

# proof name:sby file:task
FORMAL_PROOFS := dist_conservation:dist_conservation: \
  bank_exclusive:bank_exclusive: \
  latency_bound:latency_bound:estimator \
  latency_bound_line:latency_bound:line
FORMAL_BUGS := $(shell awk -F '\t' 'NR > 2 && $$1 ~ /^F[0-9]+$$/ { print $$1 }' dv/formal/bugs.tsv)

formal_name = $(firstword $(subst :, ,$(1)))

FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),formal.$(call formal_name,$(proof))) \
  $(FORMAL_BUGS:%=formal.bug.%)
FORMAL_ENV := BUILD=$(BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_PROOFS="$(strip $(FORMAL_PROOFS))"

.PHONY: formal formal-summary $(FORMAL_RUNS)

# every run takes one core
$(foreach proof,$(FORMAL_PROOFS),$(eval formal.$(call formal_name,$(proof)): ; \
  @$(FORMAL_ENV) dv/formal/run.sh proof $(subst :, ,$(proof))))

$(FORMAL_BUGS:%=formal.bug.%): formal.bug.%:
	@$(FORMAL_ENV) dv/formal/run.sh bug $*

formal: tools
	@mkdir -p $(BUILD)/test && rm -f $(FORMAL_RUNS:%=$(BUILD)/test/%)
	@$(MAKE) -k -j4 $(FORMAL_RUNS) || true
	@$(MAKE) formal-summary

formal-summary:
	@cd $(BUILD)/test && for run in $(FORMAL_RUNS); do head -n 1 $$run 2> /dev/null || echo "FAIL $$run"; done \
	  | awk '{ n[$$1]++ } END { printf "formal: %d passed, %d failed\n", n["PASS"], n["FAIL"]; exit (n["FAIL"] > 0) }'
