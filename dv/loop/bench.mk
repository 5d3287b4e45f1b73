# Loop unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

LOOP_BUILD := build/loop
LOOP_TESTS := model_calibration random random_seed2 random_seed4 bitsync bitsync_saturation lock_hysteresis \
              profile_change idle_restart bit_fifo reset service_bound jitter
LOOP_BENCH_FILES := dv/loop/loop_if.sv dv/loop/loop_bench_pkg.sv \
                    dv/loop/loop_tb.sv

.PHONY: test-loop build-loop

build-loop:
	@mkdir -p $(LOOP_BUILD)
	verilator --binary --timing --assert $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1" $(COVERAGE_FLAGS) \
	  --top-module loop_tb -Mdir $(LOOP_BUILD)/obj -Idv/loop \
	  -f rtl/loop/mrl_loop.f $(LOOP_BENCH_FILES) >$(LOOP_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(LOOP_BUILD)/build.log; echo "FAIL loop.build: Verilator build failed"; exit 1; }

# Run each test in its own simulation, two at a time
# Print each result as its test ends, so that a mutant run can stop at the first failure.
test-loop: build-loop
	@echo "loop: running $(words $(LOOP_TESTS)) tests"
	@printf '%s\n' $(LOOP_TESTS) | xargs -P 2 -I{} sh -c \
	  '$(LOOP_BUILD)/obj/Vloop_tb +test={} $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/loop_{}.dat) >$(LOOP_BUILD)/{}.log 2>&1; \
	   grep -q -E "^(PASS|FAIL) loop\.{}" $(LOOP_BUILD)/{}.log || echo "FAIL loop.{}: simulation ended without a result" >>$(LOOP_BUILD)/{}.log; \
	   grep -E "^(PASS|FAIL) " $(LOOP_BUILD)/{}.log'
	@for test in $(LOOP_TESTS); do grep -v -E '^- |^(PASS|FAIL) ' $(LOOP_BUILD)/$$test.log; done
	@! grep -h -E '^FAIL ' $(addprefix $(LOOP_BUILD)/,$(addsuffix .log,$(LOOP_TESTS))) >/dev/null
