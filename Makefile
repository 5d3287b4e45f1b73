# Murrelet-GNSS build, check and sign-off targets

SHELL := /bin/bash
BUILD ?= build
TOP ?= mrl_top
TOP_LIST ?= rtl/mrl_top.f
TTS_LIST ?= rtl/mrl_tts.f
NUM_CORES ?= $(shell nproc)
VERILATOR ?= verilator
MUTANT_UNITS ?= corr fe fft loop ffe acq time csr tts_dmtd tts_tod tts_stamp tts_servo tts_csr
BUILD_JOBS ?= $(shell nproc)

# Keep one C++ file per Verilator output file, because grouped files change as a whole when one
# module changes and then miss the compiler cache.
VERILATOR_JOBS = -j $(BUILD_JOBS) --output-groups 0

# C++ optimization of the bench builds, lowered by benches that build far longer than they run
SIM_OPT = -O1
VERILATOR_SIM_FLAGS = --binary --timing --assert $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style -CFLAGS "$(SIM_OPT)"

BENCH_FILES := $(sort $(wildcard dv/*/bench.mk))
BENCHES := $(patsubst dv/%/bench.mk,%,$(BENCH_FILES))

.PHONY: all lint elab test formal mutants mutants-draw coverage synth synth-unit synth-acq synth-tts gate-sim pnr model clean

all: lint elab test

include $(BENCH_FILES)

# Lint every shipped build with Verilator and slang
lint:
	@scripts/lint.sh $(TOP_LIST) $(TOP)
	@scripts/lint.sh $(TTS_LIST) mrl_tts

# Elaborate with Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@scripts/elab.sh $(TOP_LIST) $(TOP) $(BUILD)/elab
	@mkdir -p $(BUILD)/elab_tts
	@scripts/elab.sh $(TTS_LIST) mrl_tts $(BUILD)/elab_tts

# Run every bench and print the totals
test:
	@scripts/run_tests.sh $(BENCHES)

# Prove the formal properties with SymbiYosys
formal:
	@scripts/formal.sh $(BUILD)/formal

# Run the planted faults of the mutant table against their tests
# Turn off Python's locale coercion, because in the C locale it sets LC_CTYPE for every build it
# starts and ccache hashes the locale, so mutant builds would miss the objects of make test.
mutants:
	@PYTHONCOERCECLOCALE=0 python3 scripts/mutants.py run --build $(BUILD)/mutants --units "$(MUTANT_UNITS)"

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

# Synthesize one unit alone and time it the same way (UNIT=name)
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name a unit, for example make synth-unit UNIT=mrl_time"; exit 1; }
	@mkdir -p $(BUILD)/synth_$(UNIT)
	@UNIT=$(UNIT) scripts/synth.sh $(BUILD)/synth_$(UNIT) $(CURDIR)/syn/unit.mk $(UNIT)

# Synthesize the time-transfer core alone at 125 MHz, with its own constraints and a 0.8 ns margin
synth-tts:
	@mkdir -p $(BUILD)/synth_tts
	@MRL_SDC=$(CURDIR)/syn/tts/constraint.sdc MRL_MARGIN=0.8 scripts/synth.sh $(BUILD)/synth_tts $(CURDIR)/syn/tts/config.mk mrl_tts

# Synthesize the acquisition engine alone
synth-acq:
	@$(MAKE) --no-print-directory synth-unit UNIT=mrl_acq
# Lay out every unit with the OpenROAD flow, or one of them (UNIT=name), and print the reports
# The largest units come first so that the small ones fill the slots at the end.
PNR_UNITS ?= mrl_acq mrl_tts mrl_corr mrl_loop mrl_ffe mrl_time mrl_csr mrl_fe
pnr:
	@if [ -n "$(UNIT)" ]; then \
	  NUM_CORES=$(NUM_CORES) scripts/pnr.sh $(UNIT) $(BUILD)/pnr/$(UNIT); \
	else \
	  PNR_JOBS=$(PNR_JOBS) NUM_CORES=$(PNR_CORES) scripts/pnr_all.sh $(BUILD)/pnr $(PNR_UNITS); \
	fi
# Simulate the synthesized netlist from X in Icarus (GATE_NETLIST=rtl runs the bench on the RTL in Verilator)
GATE_NETLIST ?= $(BUILD)/synth/flow/results/ihp-sg13g2/mrl_top/base/1_2_yosys.v
gate-sim:
	@scripts/gate.sh $(BUILD)/gate $(GATE_NETLIST)

clean:
	rm -rf $(BUILD)
