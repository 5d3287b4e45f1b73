# Timestamp unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

STAMP_BUILD := build/tts_stamp
STAMP_SEED ?= 20261220
STAMP_TESTS := tx pulse rx_sweep rx_2ppm_k10_rise rx_2ppm_k10_fall rx_2ppm_k14_rise rx_2ppm_k14_fall rx_2ppm_k14_slow \
               rx_addend rx_rules rx_steep fifo fifo_stage regs reset_core reset_ref
STAMP_SOURCES := $(shell cat rtl/mrl_tts.f | grep -E 'mrl_tts_pkg|mrl_sync|mrl_ram_2p|_stamp') \
                 $(shell cat dv/tts_stamp/stamp_tb.f) $(wildcard dv/tts_stamp/*.svh)

.PHONY: test-tts_stamp build-tts_stamp

$(STAMP_BUILD)/obj/Vstamp_tb: $(STAMP_SOURCES) dv/tts_stamp/stamp_tb.f rtl/mrl_tts.f
	@mkdir -p $(STAMP_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --timescale 1ns/1fs --top-module stamp_tb -Mdir $(STAMP_BUILD)/obj \
	  -Idv/tts_stamp $(shell cat rtl/mrl_tts.f | grep -E 'mrl_tts_pkg|mrl_sync|mrl_ram_2p|_stamp') \
	  -f dv/tts_stamp/stamp_tb.f >$(STAMP_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(STAMP_BUILD)/build.log; echo "FAIL tts_stamp.build: Verilator build failed"; exit 1; }

build-tts_stamp: $(STAMP_BUILD)/obj/Vstamp_tb

# Run each test in its own simulation, two at a time, and print each result as its test ends
test-tts_stamp: build-tts_stamp
	@echo "tts_stamp: running $(words $(STAMP_TESTS)) tests"
	@printf '%s\n' $(STAMP_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(STAMP_BUILD)/obj/Vstamp_tb +test={} +seed=$(STAMP_SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tts_stamp_{}.dat) >$(STAMP_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) tts_stamp\.{}" $(STAMP_BUILD)/{}.log || echo "FAIL tts_stamp.{}: simulation ended without a result" >>$(STAMP_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(STAMP_BUILD)/{}.log'
	@for test in $(STAMP_TESTS); do grep -E '^  tts_stamp\.' $(STAMP_BUILD)/$$test.log | tail -n 3; done
	@! grep -h -E '^FAIL ' $(addprefix $(STAMP_BUILD)/,$(addsuffix .log,$(STAMP_TESTS))) >/dev/null
