# formal proofs at small sizes, and the deliberate test bugs that each must catch

FORMAL_TIMEOUT ?= 900

# proof name:sby file:task
FORMAL_PROOFS := dist_conservation:dist_conservation: \
  bank_exclusive:bank_exclusive: \
  latency_bound:latency_bound:estimator \
  latency_bound_line:latency_bound:line
FORMAL_PROOFS += rank_exclusive:rank_exclusive:
FORMAL_PROOFS += ecc_code:ecc_code: \
  tmr_reg:tmr_reg:narrow \
  tmr_reg_wide:tmr_reg:wide \
  tmr_reg_sync:tmr_reg:narrow_sync \
  tmr_reg_sync_wide:tmr_reg:wide_sync \
  tmr_reg_none:tmr_reg:narrow_none \
  tmr_reg_none_wide:tmr_reg:wide_none
FORMAL_BUGS := $(shell awk -F '\t' 'NR > 2 && $$1 ~ /^F[0-9]+$$/ { print $$1 }' dv/formal/bugs.tsv)

formal_name = $(firstword $(subst :, ,$(1)))

FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),formal.$(call formal_name,$(proof))) \
  $(FORMAL_BUGS:%=formal.bug.%)
FORMAL_ENV := BUILD=$(BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_PROOFS="$(strip $(FORMAL_PROOFS))"

.PHONY: $(FORMAL_RUNS)

# every run takes one core
$(foreach proof,$(FORMAL_PROOFS),$(eval formal.$(call formal_name,$(proof)): ; \
  @$(FORMAL_ENV) dv/formal/run.sh proof $(subst :, ,$(proof))))

$(FORMAL_BUGS:%=formal.bug.%): formal.bug.%:
	@$(FORMAL_ENV) dv/formal/run.sh bug $*
