# Murrelet-GNSS unit layout on IHP SG13G2

# Reuse the synthesis settings of the unit's block, then retarget them to the unit
MRL_PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
UNIT ?= mrl_fe
ifeq ($(UNIT),mrl_tts)
MRL_TOP := mrl_tts
include $(MRL_PNR_DIR)/../tts/config.mk
else
include $(MRL_PNR_DIR)/../config.mk
include $(MRL_PNR_DIR)/../unit_files.mk
endif

# Lay out the correlator at the reduced size of its small testbench, 4 channels on 2 lanes
ifeq ($(UNIT),mrl_corr)
export VERILOG_TOP_PARAMS = NUM_CHANNELS_P 4 NUM_LANES_P 2
endif

# Repair setup and hold to a margin before detailed routing
# The routed design's extracted parasitics and its sharper slews at the SRAM pins cost up to about
# 0.35 ns of hold slack after global route, where the macro hold time rises steeply as the data
# slew falls, and some setup slack on paths to the unit ports. The repair must therefore leave more
# than the final checks ask for.
export SETUP_SLACK_MARGIN = 0.3
export HOLD_SLACK_MARGIN = 0.5

# Core 20 um inside the die so the power ring fits
export CORE_MARGIN = 20

# Power grid with Metal5 straps over the SRAM macros
export PDN_TCL = $(MRL_PNR_DIR)/pdn.tcl

# Slack per corner after each stage
MRL_CORNER_SLACK := $(MRL_PNR_DIR)/corner_slack.tcl
export POST_FLOORPLAN_TCL = $(MRL_CORNER_SLACK)
export POST_DETAIL_PLACE_TCL = $(MRL_CORNER_SLACK)
export POST_CTS_TCL = $(MRL_CORNER_SLACK)
export POST_GLOBAL_ROUTE_TCL = $(MRL_PNR_DIR)/grt_antenna.tcl
export MRL_CORNER_SLACK
export POST_FINAL_REPORT_TCL = $(MRL_CORNER_SLACK)

# Pins stay off the die edges behind a macro
export PRE_IO_PLACEMENT_TCL = $(MRL_PNR_DIR)/io_exclude.tcl
export MRL_MACRO_HALO = $(firstword $(MACRO_PLACE_HALO))
