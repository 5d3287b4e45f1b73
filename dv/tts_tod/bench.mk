# Time of day and APB slave bench of the time-transfer core

TTS_TOD_BUILD := build/tts_tod
TTS_TOD_TESTS := apb irq reset advance set_step slew pps
TTS_TOD_SEED ?= 20261220
TTS_TOD_RTL := rtl/tts/mrl_tts_pkg.sv rtl/tts/mrl_tts_tod_count.sv rtl/tts/mrl_tts_tod.sv rtl/tts/mrl_tts_csr.sv
TTS_TOD_BENCH := dv/tts_tod/tts_tod_tb.sv dv/tts_tod/tts_tod_model.svh dv/tts_tod/tts_tod_tests.svh

.PHONY: test-tts_tod

# Compile without optimization, because the build takes far longer than all the tests together
$(TTS_TOD_BUILD)/obj/Vtts_tod_tb: SIM_OPT = -O0

$(TTS_TOD_BUILD)/obj/Vtts_tod_tb: $(TTS_TOD_RTL) $(TTS_TOD_BENCH)
	@mkdir -p $(TTS_TOD_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --top-module tts_tod_tb -Mdir $(TTS_TOD_BUILD)/obj \
	  -Idv/tts_tod $(TTS_TOD_RTL) dv/tts_tod/tts_tod_tb.sv >$(TTS_TOD_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TTS_TOD_BUILD)/build.log; echo "FAIL tts_tod.build: Verilator build failed"; exit 1; }

# Run each test in its own simulation, two at a time
test-tts_tod: $(TTS_TOD_BUILD)/obj/Vtts_tod_tb
	@echo "tts_tod: running $(words $(TTS_TOD_TESTS)) tests"
	@printf '%s\n' $(TTS_TOD_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(TTS_TOD_BUILD)/obj/Vtts_tod_tb +test={} +seed=$(TTS_TOD_SEED) \
	     $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tts_tod_{}.dat) >$(TTS_TOD_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) tts_tod\.{}" $(TTS_TOD_BUILD)/{}.log || echo "FAIL tts_tod.{}: simulation ended without a result" >>$(TTS_TOD_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(TTS_TOD_BUILD)/{}.log'
	@for test in $(TTS_TOD_TESTS); do grep -v -E '^(PASS|FAIL) ' $(TTS_TOD_BUILD)/$$test.log | grep -E '^- ' | grep -v ': start$$' || true; done
	@! grep -h -E '^FAIL ' $(addprefix $(TTS_TOD_BUILD)/,$(addsuffix .log,$(TTS_TOD_TESTS))) >/dev/null
