# layout of single units by the stock OpenROAD flow, outside make ci
PNR_UNITS ?= bht_link_rx bht_event_timer bht_link_align bht_egress bht_regfile bht_geom \
  bht_schedule bht_dist_intake bht_dist_lane bht_dist_accept bht_dist_pop bht_sector_fifo \
  bht_stub_store bht_accumulator bht_peak_finder bht_associator \
  bht_estimator_control bht_estimator_ends bht_estimator_line bht_estimator_choice \
  bht_estimator_numerator bht_estimator_solve bht_estimator_grade bht_merge_intake \
  bht_dup_remover bht_merge_rank bht_merge_output bht_vertex
# units past about 40,000 cells are laid out at the reduced size of rtl/bht_reduced.f
PNR_REDUCED ?= bht_sector_fifo bht_accumulator bht_associator bht_merge_intake \
  bht_dup_remover bht_merge_output bht_vertex
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= $(NPROC)
PNR_LIB_DIR := $(FLOW_HOME)/platforms/ihp-sg13g2/lib
PNR_ENV = PNR_RTL="$(abspath $(RTL))" PNR_SDC=$(abspath syn/pnr/unit.sdc) \
  PNR_BLOCK_SDC=$(abspath syn/bht.sdc) \
  PNR_DEFINES="$(if $(filter $*,$(PNR_REDUCED)),$(shell sed -n 's/^+define+/-D/p' rtl/bht_reduced.f))"

.PHONY: pnr pnr-report $(PNR_UNITS:%=pnr-%)

pnr: $(PNR_UNITS:%=pnr-%)
	@$(MAKE) pnr-report

$(PNR_UNITS:%=pnr-%): pnr-%:
	@[[ -n "$(FLOW_HOME)" && -f $(FLOW_HOME)/Makefile ]] || { echo "error: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*: log in $(PNR_DIR)/$*/flow.log"
	@UNIT=$* $(PNR_ENV) MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/flow.log; echo "error: pnr $* failed"; exit 1; }

# cells, area, utilization, worst setup and hold slack and worst recovery and
# removal slack at each corner, DRC count, unrouted nets
pnr-report:
	@printf '%-18s %8s %12s %6s %8s %8s %8s %8s %8s %8s %8s %8s %6s %6s %6s %-7s\n' unit cells \
	  "area um2" "util%" "slow su" "slow hd" "fast su" "fast hd" "slow rc" "slow rm" "fast rc" \
	  "fast rm" drc open macros size
	@status=0; for unit in $(PNR_UNITS); do \
	  size=full; [[ " $(PNR_REDUCED) " == *" $$unit "* ]] && size=reduced; \
	  UNIT=$$unit PNR_UNIT_DIR=$(abspath $(PNR_DIR)/$$unit) PNR_SIZE=$$size \
	    SLOW_LIBS="$(PNR_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_LIB_SLOW)" \
	    FAST_LIBS="$(PNR_LIB_DIR)/sg13g2_stdcell_fast_1p32V_m40C.lib $(SRAM_LIB_FAST)" \
	    openroad -no_splash -exit syn/pnr/report.tcl > $(PNR_DIR)/$$unit.report.log 2>&1 || true; \
	  tail -n 1 $(PNR_DIR)/$$unit.report.log > $(PNR_DIR)/$$unit.row; \
	  if awk -v unit=$$unit 'NF != 16 || $$1 != unit { exit 1 } \
	      { for (i = 2; i <= 15; i++) if ($$i !~ /^-?[0-9.]+$$/ && !(i >= 9 && i <= 12 && $$i == "none")) exit 1 }' $(PNR_DIR)/$$unit.row; then \
	    cat $(PNR_DIR)/$$unit.row; \
	    awk '{ for (i = 5; i <= 12; i++) if ($$i != "none" && $$i < 0) exit 1 } $$13 > 0 || $$14 > 0 { exit 1 }' \
	      $(PNR_DIR)/$$unit.row \
	      || { echo "error: pnr $$unit: negative slack, DRC violation or unrouted net"; status=1; }; \
	  else echo "error: pnr $$unit: no report, see $(PNR_DIR)/$$unit.report.log"; status=1; fi; \
	done; exit $$status
