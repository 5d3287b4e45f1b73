# Acquisition engine alone, with the full design's settings and clock

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export DESIGN_NAME = mrl_acq
export DESIGN_NICKNAME = mrl_acq
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/acq/mrl_acq.f))
