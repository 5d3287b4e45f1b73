# One unit alone (UNIT), with the full design's settings and clock

MRL_UNIT_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(MRL_UNIT_SYN_DIR)config.mk

UNIT ?= mrl_acq
include $(MRL_UNIT_SYN_DIR)unit_files.mk
