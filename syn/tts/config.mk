# Time-transfer core on IHP SG13G2

# Reuse the baseband's flow settings and SRAM macro lists, then retarget them to the core
MRL_TTS_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(MRL_TTS_SYN_DIR)/../config.mk

# The core by default, or one of its units with its own file list
MRL_TOP ?= mrl_tts
MRL_TTS_LIST ?= $(MRL_ROOT)/rtl/mrl_tts.f

export DESIGN_NAME = $(MRL_TOP)
export DESIGN_NICKNAME = $(MRL_TOP)
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_TTS_LIST)))
export SDC_FILE = $(MRL_TTS_SYN_DIR)/constraint.sdc
