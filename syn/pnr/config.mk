# stock flow settings shared by every unit; pnr.mk sets UNIT and the file lists
pnr_config_dir := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(PNR_RTL)
export VERILOG_DEFINES = -DBHT_SRAM_MACROS $(PNR_DEFINES)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(UNIT))
export SDC_FILE = $(PNR_SDC)
# the flow looks for a numeric period in the sdc, which takes it from a variable
export ABC_CLOCK_PERIOD_IN_PS = $(shell awk '/^set clock_period/ { print $$3 * 1000 }' $(PNR_BLOCK_SDC))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

export PLACE_DENSITY ?= 0.6

export HOLD_SLACK_MARGIN = 0.2
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(pnr_config_dir)cts_repair.tcl
export USE_FILL = 1

# decap cells break rule M1.b of the kit's DRC deck
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# SRAM macros
include $(pnr_config_dir)../sram.mk

PNR_MACROS_bht_geom = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x8_c3_bm_bist
PNR_MACROS_bht_stub_store = RM_IHPSG13_2P_256x32_c2_bm_bist
PNR_MACROS = $(PNR_MACROS_$(UNIT))

# The platform derates every layer by only 5%, so the global router crowds
# Metal2 over dense flop pins where the detailed router finds no room. Units
# without macros take the flow's usual derating instead.
ifeq ($(PNR_MACROS_$(UNIT)),)
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT = 0.5
endif

ifneq ($(strip $(PNR_MACROS)),)
macro_files = $(foreach macro,$(PNR_MACROS),$(filter %/$(macro)$(1),$(2)))
export ADDITIONAL_LEFS = $(call macro_files,.lef,$(SRAM_LEF))
export ADDITIONAL_GDS = $(call macro_files,.gds,$(SRAM_GDS))
export ADDITIONAL_SLOW_LIBS = $(call macro_files,_slow_1p08V_125C.lib,$(SRAM_LIB_SLOW))
export ADDITIONAL_TYP_LIBS = $(call macro_files,_typ_1p20V_25C.lib,$(SRAM_LIB_TYP))
export ADDITIONAL_FAST_LIBS = $(call macro_files,_fast_1p32V_m55C.lib,$(SRAM_LIB_FAST))
# the slang reader takes the macros as black boxes only when they are listed here
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export PDN_TCL = $(pnr_config_dir)pdn.tcl
export MACRO_PLACE_HALO = 10 10
endif

# parameters that the parent gives a unit laid out on its own
PNR_PARAMS_bht_schedule = EstimatorEnable 1
PNR_PARAMS_bht_sector_fifo = Width 64

# the macros set the floorplan, a 784 um wide table with its 237 um wide
# check-bit macro in a geometry unit and four 703 x 137 um tiles in a stub
# store
ifeq ($(UNIT),bht_geom)
export DIE_AREA = 0 0 920 420
export CORE_AREA = 20 20 900 400
else ifeq ($(UNIT),bht_stub_store)
export DIE_AREA = 0 0 800 800
export CORE_AREA = 20 20 780 780
export MACRO_PLACEMENT_TCL = $(pnr_config_dir)stub_store_macros.tcl
# The acceptance and pop stages of the distributor and the schedule have more
# port bits (5,796, 2,127 and 4,331) than a core at 40 percent utilization has
# pin positions two tracks apart on its edge, and pins one track apart crowd
# the edge beyond what the global router can take. Their dies are sized for
# their pins instead, at about 1.1 pins per um of die edge.
else ifeq ($(UNIT),bht_dist_accept)
export DIE_AREA = 0 0 1400 1400
export CORE_AREA = 20 20 1380 1380
else ifeq ($(UNIT),bht_dist_pop)
export DIE_AREA = 0 0 560 560
export CORE_AREA = 20 20 540 540
else ifeq ($(UNIT),bht_schedule)
export DIE_AREA = 0 0 1060 1060
export CORE_AREA = 20 20 1040 1040
# The intake FIFO, the merger's output buffer and the vertex histogrammer,
# mostly flops with wide multiplexers behind them, still had over 8,000
# violations each in their first detailed routing pass at 40 percent, so they
# are spread wider; the associator and the duplicate remover, of the same
# kind, take the same. The peak finder left global routing cells over
# capacity at 40 percent in a band across its core, so it is spread too. The
# link aligner with the timed reset kept about 50 violations through its
# detailed router's last passes at 40 percent, so it is spread as well.
else ifneq ($(filter $(UNIT),bht_sector_fifo bht_merge_output bht_vertex bht_associator bht_dup_remover bht_peak_finder bht_link_align),)
export CORE_UTILIZATION ?= 30
else
export CORE_UTILIZATION ?= 40
endif
