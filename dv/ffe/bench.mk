# Handover unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

FFE_BUILD := build/ffe
FFE_TESTS := sweep_low sweep_high handover_rate idle_cancel bit_edge residual_200 code_wrap refusals weak \
             reset_threshold restart_weak many doppler_limit foreign_dumps reset late_start late_outcome
FFE_BENCH_FILES := dv/ffe/ffe_if.sv dv/ffe/ffe_bench_pkg.sv dv/ffe/ffe_tb.sv

.PHONY: test-ffe build-ffe

build-ffe:
	@mkdir -p $(FFE_BUILD)
	verilator --binary --timing --assert $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1" $(COVERAGE_FLAGS) \
	  --top-module ffe_tb -Mdir $(FFE_BUILD)/obj -Idv/ffe \
	  -f rtl/ffe/mrl_ffe.f $(FFE_BENCH_FILES) >$(FFE_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(FFE_BUILD)/build.log; echo "FAIL ffe.build: Verilator build failed"; exit 1; }

# Run each test in its own simulation, two at a time
# Print each result as its test ends, so that a mutant run can stop at the first failure.
test-ffe: build-ffe
	@echo "ffe: running $(words $(FFE_TESTS)) tests"
	@printf '%s\n' $(FFE_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(FFE_BUILD)/obj/Vffe_tb +test={} $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/ffe_{}.dat) >$(FFE_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) ffe\.{}" $(FFE_BUILD)/{}.log || echo "FAIL ffe.{}: simulation ended without a result" >>$(FFE_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(FFE_BUILD)/{}.log'
	@for test in $(FFE_TESTS); do grep -E 'figure|%Error' $(FFE_BUILD)/$$test.log; done
	@! grep -h -E '^FAIL ' $(addprefix $(FFE_BUILD)/,$(addsuffix .log,$(FFE_TESTS))) >/dev/null

# Handover rate over 1,000 trials with fresh seeds, beside the fixed-seed figure of
# ffe.handover_rate. Not part of make test. FFE_STATS_SEED repeats an earlier run.
FFE_STATS_SEED ?=
FFE_STATS_TRIALS ?= 1000

.PHONY: test-ffe-stats

test-ffe-stats: build-ffe
	@seed='$(FFE_STATS_SEED)'; [ -n "$$seed" ] || seed=$$(od -An -N4 -tu4 /dev/urandom | tr -d ' '); \
	echo "ffe: $(FFE_STATS_TRIALS) trials with seed $$seed beside ffe.handover_rate (repeat with FFE_STATS_SEED=$$seed)"; \
	$(FFE_BUILD)/obj/Vffe_tb +test=handover_rate >$(FFE_BUILD)/stats_handover_rate.log 2>&1 & \
	stdbuf -oL $(FFE_BUILD)/obj/Vffe_tb +test=handover_stats +seed=$$seed +trials=$(FFE_STATS_TRIALS) +watchdog=400000000 \
	  2>&1 | tee $(FFE_BUILD)/stats_handover_stats.log | grep --line-buffered -E 'trials done|^(PASS|FAIL)|%Error'; \
	wait; \
	python3 dv/ffe/handover_stats.py $(FFE_BUILD)/stats_handover_rate.log $(FFE_BUILD)/stats_handover_stats.log
