# Murrelet-GNSS full design on IHP SG13G2

export DESIGN_NAME = mrl_top
export DESIGN_NICKNAME = mrl_top
export PLATFORM = ihp-sg13g2

MRL_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
MRL_ROOT := $(abspath $(MRL_SYN_DIR)/..)
MRL_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Sources from the top file list
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/mrl_top.f))
export SDC_FILE = $(MRL_SYN_DIR)/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export SYNTH_CANONICALIZE_TCL = $(MRL_SYN_DIR)/canonicalize.tcl

# Let the FFT twiddle ROMs (512 x 31) through as logic. This also admits the loop channel state
# (16 x 667), a flop array above 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 16384

# Every IHP SRAM macro the wrappers can pick
MRL_MACROS := $(notdir $(basename $(wildcard $(MRL_SRAM)/lef/RM_IHPSG13_*.lef)))
export ADDITIONAL_LEFS = $(foreach m,$(MRL_MACROS),$(MRL_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(MRL_MACROS),$(MRL_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MRL_MACROS),$(MRL_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(MRL_MACROS),$(MRL_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MRL_MACROS),$(MRL_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

# Corners and layout
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
