# Top-level bench: one binary, tests chosen by plusarg
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

TOP_BUILD := build/top
TOP_TESTS ?= all
TOP_SEED ?= 20261220
TOP_BENCH_SOURCES := $(shell cat dv/top/mrl_top_tb.f) $(wildcard dv/top/*.svh)

.PHONY: test-top

$(TOP_BUILD)/obj/Vmrl_top_tb: rtl/mrl_top.f $(shell cat rtl/mrl_top.f) $(TOP_BENCH_SOURCES) include/mrl_regs.h
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --top-module mrl_top_tb -Mdir $(TOP_BUILD)/obj \
	  -CFLAGS "-I$(CURDIR)/include" -f rtl/mrl_top.f -f dv/top/mrl_top_tb.f

# A failed RTL assertion stops the simulation in the middle of a test, so name that test as failed
test-top: $(TOP_BUILD)/obj/Vmrl_top_tb
	@echo "top: running $(TOP_TESTS) with seed $(TOP_SEED)"
	@stdbuf -oL $(TOP_BUILD)/obj/Vmrl_top_tb +test=$(TOP_TESTS) +seed=$(TOP_SEED) \
	  $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/top.dat) 2>&1 | tee $(TOP_BUILD)/sim.log; \
	  sim=$${PIPESTATUS[0]}; \
	  unfinished=$$(awk '/^-- top\.[^ ]+ starts$$/ { name = $$2 } \
	    /^(PASS|FAIL) top\./ && ($$2 == name || $$2 == name ":") { name = "" } \
	    END { print name }' $(TOP_BUILD)/sim.log); \
	  if [ -n "$$unfinished" ]; then \
	    echo "FAIL $$unfinished: simulation ended without a result (exit $$sim)" | tee -a $(TOP_BUILD)/sim.log; \
	  fi; \
	  exit $$sim
