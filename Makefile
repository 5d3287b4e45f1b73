# Murrelet-GNSS build, check and sign-off targets

SHELL := /bin/bash
BUILD ?= build
TOP ?= mrl_top
TOP_LIST ?= rtl/mrl_top.f
VERILATOR ?= verilator
MUTANT_UNITS ?= corr fe fft loop ffe acq time csr
VERILATOR_SIM_FLAGS = --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1"

BENCH_FILES := $(sort $(wildcard dv/*/bench.mk))
BENCHES := $(patsubst dv/%/bench.mk,%,$(BENCH_FILES))

.PHONY: all lint elab test formal mutants mutants-draw coverage synth synth-acq pnr model clean

all: lint elab test

include $(BENCH_FILES)

# Lint every shipped build with Verilator and slang
lint:
	@scripts/lint.sh $(TOP_LIST) $(TOP)

# Elaborate with Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@scripts/elab.sh $(TOP_LIST) $(TOP) $(BUILD)/elab

# Run every bench and print the totals
test:
	@scripts/run_tests.sh $(BENCHES)

# Prove the formal properties with SymbiYosys
formal:
	@scripts/formal.sh $(BUILD)/formal

# Run the planted faults of the mutant table against their tests
mutants:
	@python3 scripts/mutants.py run --build $(BUILD)/mutants --units "$(MUTANT_UNITS)"

# Draw a unit's share of mutant lines into the table (UNIT=name)
mutants-draw:
	@python3 scripts/mutants.py draw --unit $(UNIT)

# Measure line and branch coverage of the RTL over the benches
coverage:
	@scripts/coverage.sh $(BUILD)/coverage

# Synthesize the full design and time it at the slow corner
synth:
	@mkdir -p $(BUILD)/synth
	@scripts/synth.sh $(BUILD)/synth

# Synthesize the acquisition engine alone and time it the same way
synth-acq:
	@mkdir -p $(BUILD)/synth_acq
	@scripts/synth.sh $(BUILD)/synth_acq $(CURDIR)/syn/acq.mk mrl_acq

clean:
	rm -rf $(BUILD)
