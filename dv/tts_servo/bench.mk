# Servo unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

TTS_SERVO_BUILD := build/tts_servo
TTS_SERVO_TESTS := registers exact_dmtd exact_pulse exact_firmware response_dmtd response_rate latency \
                   clamps step lock holdover holdover_other mode_change timeouts reset_mid_update \
                   error_forms cancel
TTS_SERVO_RTL := rtl/tts/mrl_tts_pkg.sv rtl/tts/mrl_tts_servo_mult.sv rtl/tts/mrl_tts_servo_filter.sv \
                 rtl/tts/mrl_tts_servo.sv
TTS_SERVO_BENCH := dv/tts_servo/servo_if.sv dv/tts_servo/servo_bench_pkg.sv dv/tts_servo/servo_tb.sv

.PHONY: test-tts_servo build-tts_servo

build-tts_servo: $(TTS_SERVO_BUILD)/obj/Vservo_tb

$(TTS_SERVO_BUILD)/obj/Vservo_tb: $(TTS_SERVO_RTL) $(TTS_SERVO_BENCH) $(wildcard dv/tts_servo/*.svh) dv/tts_servo/bench.mk
	@mkdir -p $(TTS_SERVO_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --top-module servo_tb -Mdir $(TTS_SERVO_BUILD)/obj \
	  -Idv/tts_servo $(TTS_SERVO_RTL) $(TTS_SERVO_BENCH) >$(TTS_SERVO_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TTS_SERVO_BUILD)/build.log; echo "FAIL tts_servo.build: Verilator build failed"; exit 1; }

# Run each test in its own simulation, two at a time
test-tts_servo: build-tts_servo
	@echo "tts_servo: running $(words $(TTS_SERVO_TESTS)) tests"
	@printf '%s\n' $(TTS_SERVO_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(TTS_SERVO_BUILD)/obj/Vservo_tb +test={} $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tts_servo_{}.dat) >$(TTS_SERVO_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) tts_servo\.{}" $(TTS_SERVO_BUILD)/{}.log || echo "FAIL tts_servo.{}: simulation ended without a result" >>$(TTS_SERVO_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(TTS_SERVO_BUILD)/{}.log'
	@for test in $(TTS_SERVO_TESTS); do grep -v -E '^- |^(PASS|FAIL) ' $(TTS_SERVO_BUILD)/$$test.log || true; done
	@! grep -h -E '^FAIL ' $(addprefix $(TTS_SERVO_BUILD)/,$(addsuffix .log,$(TTS_SERVO_TESTS))) >/dev/null
