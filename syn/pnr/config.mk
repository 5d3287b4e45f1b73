# Murrelet-GNSS unit layout on IHP SG13G2

# Reuse the synthesis settings, then retarget them to one unit
MRL_PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(MRL_PNR_DIR)/../config.mk

UNIT ?= mrl_fe
include $(MRL_PNR_DIR)/../unit_files.mk

# Core 20 um inside the die so the power ring fits
export CORE_MARGIN = 20

# Power grid with Metal5 straps over the SRAM macros
export PDN_TCL = $(MRL_PNR_DIR)/pdn.tcl

# Slack per corner after each stage
MRL_CORNER_SLACK := $(MRL_PNR_DIR)/corner_slack.tcl
export POST_FLOORPLAN_TCL = $(MRL_CORNER_SLACK)
export POST_DETAIL_PLACE_TCL = $(MRL_CORNER_SLACK)
export POST_CTS_TCL = $(MRL_CORNER_SLACK)
export POST_GLOBAL_ROUTE_TCL = $(MRL_CORNER_SLACK)
export POST_FINAL_REPORT_TCL = $(MRL_CORNER_SLACK)

# Pins stay off the die edges behind a macro
export PRE_IO_PLACEMENT_TCL = $(MRL_PNR_DIR)/io_exclude.tcl
export MRL_MACRO_HALO = $(firstword $(MACRO_PLACE_HALO))
