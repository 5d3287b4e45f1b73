# Time-transfer core bench: one binary with the design, one without for the bench's own check
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

TTS_BUILD := build/tts
TTS_SEED ?= 20261220
TTS_JOBS ?= 2
TTS_TESTS ?= reg_reset reg_readback reg_refusal reg_wide fifo interrupts pps_seconds pps_step_slew dmtd_sweep dmtd_average \
             pull_in helper_mismatch locked_phase stamps stamps_rate pulse_stamps stamps_coarse pulse_loop two_way \
             hold_firmware hold_dmtd hold_pulse reset_core reset_helper reset_ref reset_held_write \
             servo_step step_second_write step_second_range step_commit
TTS_LONG_TESTS ?= pull_in_long
TTS_CHECK_TESTS := bench_clocks bench_model
TTS_BENCH_SOURCES := dv/common/mrl_apb_if.sv dv/common/mrl_apb_pkg.sv dv/tts/tts_if.sv dv/tts/tts_bench_pkg.sv
TTS_BENCH_DEPS := $(TTS_BENCH_SOURCES) $(wildcard dv/tts/*.svh)
TTS_FLAGS := --timescale 1ns/1fs -Wno-ZERODLY -Idv/tts

.PHONY: test-tts test-tts-long test-tts-bench build-tts

# Compile the bench check without optimization, because its build takes far longer than its tests
$(TTS_BUILD)/check/Vtts_bench_check: SIM_OPT = -O0

$(TTS_BUILD)/check/Vtts_bench_check: $(TTS_BENCH_DEPS) dv/tts/tts_bench_check.sv
	@mkdir -p $(TTS_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TTS_FLAGS) --top-module tts_bench_check -Mdir $(TTS_BUILD)/check \
	  $(TTS_BENCH_SOURCES) dv/tts/tts_bench_check.sv >$(TTS_BUILD)/check_build.log 2>&1 \
	  || { tail -n 30 $(TTS_BUILD)/check_build.log; echo "FAIL tts.build: Verilator build of the bench check failed"; exit 1; }

$(TTS_BUILD)/obj/Vtts_tb: rtl/mrl_tts.f $(shell cat rtl/mrl_tts.f) $(TTS_BENCH_DEPS) dv/tts/tts_tb.sv $(wildcard dv/tts/tts_probe*.sv)
	@mkdir -p $(TTS_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) $(TTS_FLAGS) --top-module tts_tb -Mdir $(TTS_BUILD)/obj \
	  -f rtl/mrl_tts.f $(TTS_BENCH_SOURCES) $(wildcard dv/tts/tts_probe*.sv) dv/tts/tts_tb.sv >$(TTS_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TTS_BUILD)/build.log; echo "FAIL tts.build: Verilator build of the bench failed"; exit 1; }

build-tts: $(TTS_BUILD)/check/Vtts_bench_check $(TTS_BUILD)/obj/Vtts_tb

# Run each test in its own simulation, TTS_JOBS at a time, and print each result as it ends
define tts_run
	@echo "tts: running $(words $(2)) tests"
	@printf '%s\n' $(2) | xargs -P $(TTS_JOBS) -I{} sh -c \
	  '$(1) +test={} +seed=$(TTS_SEED) $(3) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tts_{}.dat) >$(TTS_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) tts\.{}" $(TTS_BUILD)/{}.log || echo "FAIL tts.{}: simulation ended without a result" >>$(TTS_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(TTS_BUILD)/{}.log'
	@for test in $(2); do grep -v -E '^- |^(PASS|FAIL) ' $(TTS_BUILD)/$$test.log || true; done
	@! grep -h -E '^FAIL ' $(addprefix $(TTS_BUILD)/,$(addsuffix .log,$(2))) >/dev/null
endef

# The bench's own clock and model check, which needs no design
test-tts-bench: $(TTS_BUILD)/check/Vtts_bench_check
	$(call tts_run,$(TTS_BUILD)/check/Vtts_bench_check,$(TTS_CHECK_TESTS),)

test-tts: test-tts-bench $(TTS_BUILD)/obj/Vtts_tb
	$(call tts_run,$(TTS_BUILD)/obj/Vtts_tb,$(TTS_TESTS),+limit_ms=60)

# The pull-in at N = 2^14 and other long runs
test-tts-long: $(TTS_BUILD)/obj/Vtts_tb
	$(call tts_run,$(TTS_BUILD)/obj/Vtts_tb,$(TTS_LONG_TESTS),+limit_ms=400)
