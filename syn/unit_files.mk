# File list of one unit (UNIT), shared by unit synthesis and unit layout

MRL_UNIT_DIR := rtl/$(patsubst mrl_%,%,$(UNIT))
MRL_UNIT_LIST := $(wildcard $(MRL_ROOT)/$(MRL_UNIT_DIR)/$(UNIT).f)

# Take the unit's own file list, or else the packages, common modules and unit folder of the top
# list. The whole design (UNIT=mrl_top) keeps the top list of the synthesis configuration.
ifeq ($(UNIT),mrl_top)
MRL_UNIT_FILES := $(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/mrl_top.f)
else ifneq ($(MRL_UNIT_LIST),)
MRL_UNIT_FILES := $(shell grep -v '^\s*$$' $(MRL_UNIT_LIST))
else
MRL_UNIT_FILES := $(shell grep -E '_pkg\.sv$$|^rtl/common/|^$(MRL_UNIT_DIR)/' $(MRL_ROOT)/rtl/mrl_top.f)
endif

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(MRL_UNIT_FILES))
