# DDMTD unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

TTS_DMTD_BUILD := build/tts_dmtd
TTS_DMTD_TESTS := phase_sweep averaging periods lost_ref lost_local mismatch local_range k_range glitch \
                  reset_helper reset_core reset_core_start registers handshake \
                  quick_reenable reset_flags fields_after_disable restart_in_flight
TTS_DMTD_RTL := rtl/tts/mrl_tts_pkg.sv rtl/common/mrl_sync.sv rtl/common/mrl_cdc_handshake.sv \
                rtl/tts/mrl_tts_dmtd_beat.sv rtl/tts/mrl_tts_dmtd_phase.sv rtl/tts/mrl_tts_dmtd_regs.sv \
                rtl/tts/mrl_tts_dmtd.sv
TTS_DMTD_BENCH_FILES := formal/tts/mrl_cdc_handshake_check.sv dv/tts_dmtd/tts_dmtd_if.sv \
                        dv/tts_dmtd/tts_dmtd_bench_pkg.sv dv/tts_dmtd/tts_dmtd_tb.sv

.PHONY: test-tts_dmtd build-tts_dmtd

build-tts_dmtd:
	@mkdir -p $(TTS_DMTD_BUILD)
	@echo "tts_dmtd: building the bench"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --timescale 1ns/1fs --top-module tts_dmtd_tb -Mdir $(TTS_DMTD_BUILD)/obj \
	  -Idv/tts_dmtd $(TTS_DMTD_RTL) $(TTS_DMTD_BENCH_FILES) >$(TTS_DMTD_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TTS_DMTD_BUILD)/build.log; echo "FAIL tts_dmtd.build: Verilator build failed"; exit 1; }

# Run each test in its own simulation, two at a time, and print each result as its test ends
test-tts_dmtd: build-tts_dmtd
	@echo "tts_dmtd: running $(words $(TTS_DMTD_TESTS)) tests"
	@printf '%s\n' $(TTS_DMTD_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(TTS_DMTD_BUILD)/obj/Vtts_dmtd_tb +test={} $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tts_dmtd_{}.dat) >$(TTS_DMTD_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) tts_dmtd\.{}" $(TTS_DMTD_BUILD)/{}.log || echo "FAIL tts_dmtd.{}: simulation ended without a result" >>$(TTS_DMTD_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(TTS_DMTD_BUILD)/{}.log'
	@for test in $(TTS_DMTD_TESTS); do grep -E '^  tts_dmtd' $(TTS_DMTD_BUILD)/$$test.log; done
	@! grep -h -E '^FAIL ' $(addprefix $(TTS_DMTD_BUILD)/,$(addsuffix .log,$(TTS_DMTD_TESTS))) >/dev/null
