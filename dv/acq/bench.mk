# Acquisition unit bench

ACQ_BUILD := build/acq
ACQ_SIM_FLAGS ?= --binary --timing --assert $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1"
ACQ_BENCH_FILES := dv/common/mrl_signal_pkg.sv dv/acq/acq_model_pkg.sv dv/acq/acq_scene_pkg.sv \
  dv/acq/acq_tb.sv
ACQ_SEED ?= 1
ACQ_UNIT_TESTS := busy_done,exact_basic,exact_random,abort,start_busy,reset_mid,capture_refused
ACQ_USE_CASE_TESTS := cold_timing,cold_timing_check,detect,false_alarm,long_integration,map_dump
ACQ_CORNER_TESTS := bit_edge_1ms,bit_edge_10ms,between_bins,strong_xcorr,strong_with_weak,blind_zone
ACQ_XCORR_TESTS := strong_xcorr_1ms,strong_with_weak_1ms
ACQ_PORT_TESTS := result_ports,snap_cancel
ACQ_TESTS ?= $(ACQ_UNIT_TESTS),$(ACQ_USE_CASE_TESTS),$(ACQ_CORNER_TESTS),$(ACQ_XCORR_TESTS),$(ACQ_PORT_TESTS)
ACQ_STATS_TESTS ?= detect_stats,false_alarm_stats,search_time_10,long_refine

# Cycles a search may take before it fails, empty for the bench's own 40,000,000
ACQ_SEARCH_LIMIT ?=

.PHONY: test-acq test-acq-stats acq-build

acq-build:
	@mkdir -p $(ACQ_BUILD)
	@echo "acq: building the bench"
	verilator $(ACQ_SIM_FLAGS) --top-module acq_tb -Mdir $(ACQ_BUILD)/obj -Idv/acq \
	  -f rtl/acq/mrl_acq.f $(ACQ_BENCH_FILES)

# Run the tests, then check the dumped map with NumPy
test-acq: acq-build
	@rm -f $(ACQ_BUILD)/map.txt $(ACQ_BUILD)/snapshot.txt $(ACQ_BUILD)/map_truth.txt
	@echo "acq: running the simulation"
	@$(ACQ_BUILD)/obj/Vacq_tb +tests=$(ACQ_TESTS) +seed=$(ACQ_SEED) +dump_dir=$(ACQ_BUILD) \
	  $(if $(ACQ_SEARCH_LIMIT),+search_limit=$(ACQ_SEARCH_LIMIT)) \
	  | tee $(ACQ_BUILD)/sim.log; sim=$${PIPESTATUS[0]}; \
	  python3 dv/acq/numpy_map_check.py $(ACQ_BUILD); check=$$?; \
	  [ $$sim -eq 0 ] && [ $$check -eq 0 ] && ! grep -q '^FAIL ' $(ACQ_BUILD)/sim.log

# Detection and false alarm statistics of use case 2 and the 1 ms x 10 search time
test-acq-stats: acq-build
	@echo "acq: running the statistics"
	@$(ACQ_BUILD)/obj/Vacq_tb +tests=$(ACQ_STATS_TESTS) +seed=$(ACQ_SEED) | tee $(ACQ_BUILD)/stats.log; \
	  sim=$${PIPESTATUS[0]}; [ $$sim -eq 0 ] && ! grep -q '^FAIL ' $(ACQ_BUILD)/stats.log
