# Time-transfer core alone on IHP SG13G2

# Reuse the baseband's flow settings, then retarget them to the core
MRL_TTS_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(MRL_TTS_SYN_DIR)/../config.mk

export DESIGN_NAME = mrl_tts
export DESIGN_NICKNAME = mrl_tts
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/mrl_tts.f))
export SDC_FILE = $(MRL_TTS_SYN_DIR)/constraint.sdc
