# FFT unit bench
# COVERAGE_FLAGS and COVERAGE_DIR stay empty except under scripts/coverage.sh

FFT_BUILD := build/fft
# Compile without optimization, because the build takes far longer than the simulation
FFT_SIM_FLAGS ?= --binary --timing --assert --x-initial unique $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0"
FFT_BENCH_FILES := dv/fft/fft_bench_pkg.sv dv/fft/fft_harness.sv dv/fft/tb_fft.sv

.PHONY: test-fft

test-fft:
	@mkdir -p $(FFT_BUILD)
	@echo "fft: building the bench"
	verilator $(FFT_SIM_FLAGS) $(COVERAGE_FLAGS) --top-module tb_fft -Mdir $(FFT_BUILD)/obj \
	  -f rtl/fft/mrl_fft.f $(FFT_BENCH_FILES)
	@rm -f $(FFT_BUILD)/*.txt
	@echo "fft: running the simulation"
	@$(FFT_BUILD)/obj/Vtb_fft +out=$(FFT_BUILD) +verilator+rand+reset+2 +verilator+seed+11 \
	  $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/fft.dat); sim=$$?; \
	  python3 dv/fft/fft_check.py $(FFT_BUILD); check=$$?; \
	  [ $$sim -eq 0 ] && [ $$check -eq 0 ]

# Same bench against the IHP SRAM simulation models, outside the regular run
PDK_ROOT ?= /opt/pdk
FFT_MACRO_MODELS := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/, \
  RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v RM_IHPSG13_2P_core_behavioral_ideal.v \
  RM_IHPSG13_2P_1024x32_c2_bm_bist.v RM_IHPSG13_2P_512x32_c2_bm_bist.v \
  RM_IHPSG13_2P_256x32_c2_bm_bist.v RM_IHPSG13_2P_64x32_c2.v)

.PHONY: test-fft-macros

test-fft-macros:
	@mkdir -p $(FFT_BUILD)/macro/out
	@echo "fft: building the bench on the SRAM macro models"
	verilator $(FFT_SIM_FLAGS) -Wno-SPECIFYIGN +define+MRL_SRAM_MACROS +define+FUNCTIONAL --top-module tb_fft \
	  -Mdir $(FFT_BUILD)/macro/obj $(FFT_MACRO_MODELS) -f rtl/fft/mrl_fft.f $(FFT_BENCH_FILES)
	@rm -f $(FFT_BUILD)/macro/out/*.txt
	@echo "fft: running the simulation"
	@$(FFT_BUILD)/macro/obj/Vtb_fft +out=$(FFT_BUILD)/macro/out +verilator+rand+reset+2 +verilator+seed+11; sim=$$?; \
	  python3 dv/fft/fft_check.py $(FFT_BUILD)/macro/out; check=$$?; \
	  [ $$sim -eq 0 ] && [ $$check -eq 0 ]

# FFT alone through the synthesis step of the OpenROAD flow, outside the regular run
FFT_SYNTH := $(abspath $(BUILD)/synth-fft)

.PHONY: synth-fft

synth-fft:
	@mkdir -p $(FFT_SYNTH)/flow
	@echo "fft: yosys through the OpenROAD flow, top mrl_fft (log $(FFT_SYNTH)/flow.log)"
	@export TMPDIR=/tmp PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2; \
	  make -C $(FFT_SYNTH)/flow -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/dv/fft/synth.mk \
	  WORK_HOME=$(FFT_SYNTH)/flow synth > $(FFT_SYNTH)/flow.log 2>&1 \
	  || { echo "fft: synthesis FAILED, see $(FFT_SYNTH)/flow.log"; \
	       grep -E 'ERROR|Error' $(FFT_SYNTH)/flow.log | head -20; exit 1; }
	@python3 dv/fft/synth_cells.py $(FFT_SYNTH)/flow/reports/ihp-sg13g2/mrl_fft/base/synth_stat.txt
	@mkdir -p $(FFT_SYNTH)/timing
	@echo "fft: OpenROAD repair_design and slow corner timing (log $(FFT_SYNTH)/timing.log)"
	@export PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  MRL_NETLIST=$(FFT_SYNTH)/flow/results/ihp-sg13g2/mrl_fft/base/1_2_yosys.v MRL_REPORTS=$(FFT_SYNTH)/timing; \
	  openroad -no_splash -exit dv/fft/synth_timing.tcl > $(FFT_SYNTH)/timing.log 2>&1 \
	  || { echo "fft: timing FAILED, see $(FFT_SYNTH)/timing.log"; exit 1; }
	@grep '^fft:' $(FFT_SYNTH)/timing.log
	@grep -q 'carry-save registers' $(FFT_SYNTH)/timing.log \
	  || { echo "fft: timing FAILED, no path into the carry-save registers"; exit 1; }
