# stock flow settings shared by every unit; pnr.mk sets UNIT and the file lists
export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(PNR_RTL)
export VERILOG_DEFINES = $(PNR_DEFINES)
export SDC_FILE = $(PNR_SDC)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.6
export HOLD_SLACK_MARGIN = 0.2
export USE_FILL = 1

# decap cells break rule M1.b of the kit's DRC deck
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
