# SRAM macros that bht_ram_1p and bht_ram_1r1w tile, all from the PDK
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

SRAM_MACROS := \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist

SRAM_VERILOG := $(SRAM_MACROS:%=$(SRAM_DIR)/verilog/%.v)
SRAM_LEF := $(SRAM_MACROS:%=$(SRAM_DIR)/lef/%.lef)
SRAM_GDS := $(SRAM_MACROS:%=$(SRAM_DIR)/gds/%.gds)
SRAM_LIB_SLOW := $(SRAM_MACROS:%=$(SRAM_DIR)/lib/%_slow_1p08V_125C.lib)
SRAM_LIB_TYP := $(SRAM_MACROS:%=$(SRAM_DIR)/lib/%_typ_1p20V_25C.lib)
SRAM_LIB_FAST := $(SRAM_MACROS:%=$(SRAM_DIR)/lib/%_fast_1p32V_m55C.lib)
