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

# Repair setup to a margin before detailed routing, and hold to a wider one after global route
# The routed design's extracted parasitics cost some of the slack that the estimates show, so the
# repair must leave more than the final checks ask for. The hold margin after global route is
# applied by syn/pnr/grt_repair.tcl, while clock tree synthesis keeps the synthesis margin.
export SETUP_SLACK_MARGIN = 0.3
export MRL_ROUTE_HOLD_MARGIN = 0.45

# Core 20 um inside the die so the power ring fits
export CORE_MARGIN = 20

# Power grid with Metal5 straps over the SRAM macros
export PDN_TCL = $(MRL_PNR_DIR)/pdn.tcl

# Slack per corner after each stage
MRL_CORNER_SLACK := $(MRL_PNR_DIR)/corner_slack.tcl
export POST_FLOORPLAN_TCL = $(MRL_CORNER_SLACK)
export POST_DETAIL_PLACE_TCL = $(MRL_CORNER_SLACK)
export POST_CTS_TCL = $(MRL_CORNER_SLACK)
export POST_GLOBAL_ROUTE_TCL = $(MRL_PNR_DIR)/grt_repair.tcl
export MRL_CORNER_SLACK
export POST_FINAL_REPORT_TCL = $(MRL_CORNER_SLACK)

# Pins stay off the die edges behind a macro
export PRE_IO_PLACEMENT_TCL = $(MRL_PNR_DIR)/io_exclude.tcl
export MRL_MACRO_HALO = $(firstword $(MACRO_PLACE_HALO))
