# Time-transfer core on IHP SG13G2

MRL_TTS_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
MRL_ROOT := $(abspath $(MRL_TTS_SYN_DIR)/../..)

# The core by default, or one of its units with its own file list
MRL_TOP ?= mrl_tts
MRL_TTS_LIST ?= $(MRL_ROOT)/rtl/mrl_tts.f

export DESIGN_NAME = $(MRL_TOP)
export DESIGN_NICKNAME = $(MRL_TOP)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_TTS_LIST)))
export SDC_FILE = $(MRL_TTS_SYN_DIR)/constraint.sdc

# Front end and mapping, as for the baseband
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export SYNTH_CANONICALIZE_TCL = $(MRL_ROOT)/syn/canonicalize.tcl

# Corners and layout
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
