# FFT alone on IHP SG13G2

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../../syn/config.mk

MRL_FFT_DIR := $(MRL_ROOT)/dv/fft

export DESIGN_NAME = mrl_fft
export DESIGN_NICKNAME = mrl_fft
export VERILOG_FILES = $(addprefix $(MRL_ROOT)/,$(shell grep -v '^\s*$$' $(MRL_ROOT)/rtl/fft/mrl_fft.f))
export SDC_FILE = $(MRL_FFT_DIR)/synth.sdc

# Stock memory limit, so a twiddle table that would be inferred as a large ROM is refused
export SYNTH_MEMORY_MAX_BITS = 4096
