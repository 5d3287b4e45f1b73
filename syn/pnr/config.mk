# Murrelet-GNSS unit layout on IHP SG13G2

# Reuse the synthesis settings, then retarget them to one unit
MRL_PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(MRL_PNR_DIR)/../config.mk

UNIT ?= mrl_fe
MRL_UNIT_DIR := rtl/$(patsubst mrl_%,%,$(UNIT))
MRL_UNIT_LIST := $(wildcard $(MRL_ROOT)/$(MRL_UNIT_DIR)/$(UNIT).f)

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Take the unit's own file list, or else the packages, common modules and unit folder of the top
# list. The whole design (UNIT=mrl_top) keeps the top list of the synthesis configuration.
ifeq ($(UNIT),mrl_top)
MRL_UNIT_FILES := $(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/mrl_top.f)
else ifneq ($(MRL_UNIT_LIST),)
MRL_UNIT_FILES := $(shell grep -v '^\s*$$' $(MRL_UNIT_LIST))
else
MRL_UNIT_FILES := $(shell grep -E '_pkg\.sv$$|^rtl/common/|^$(MRL_UNIT_DIR)/' $(MRL_ROOT)/rtl/mrl_top.f)
endif
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(MRL_UNIT_FILES))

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
