# Dump engine pick bench in Icarus

FFE_PICK_BUILD := $(BUILD)/ffe_pick
FFE_PICK_TESTS := order_all single wrap handover
FFE_PICK_RTL := rtl/pkg/mrl_pkg.sv rtl/acq/mrl_acq_pkg.sv rtl/ffe/mrl_ffe_pkg.sv rtl/common/mrl_ram_1p_macro.sv \
                rtl/common/mrl_ram_1p.sv rtl/common/mrl_cordic.sv rtl/ffe/mrl_ffe_mult.sv rtl/ffe/mrl_ffe_dump.sv
FFE_PICK_SRAMS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

.PHONY: test-ffe_pick build-ffe_pick

# Build the unit as synthesis sees it, with the SRAM model for its sums RAM, because Icarus cannot
# parse the concurrent assertions that the other builds keep
build-ffe_pick:
	@mkdir -p $(FFE_PICK_BUILD)
	@version=$$(iverilog -V 2>/dev/null | head -n 1); \
	case "$$version" in \
	  "Icarus Verilog version 13."*) echo "ffe_pick: $$version" ;; \
	  *) echo "FAIL ffe_pick.build: Icarus Verilog 13 is not on PATH (found '$$version')"; exit 1 ;; \
	esac
	@ls $(FFE_PICK_SRAMS)/RM_IHPSG13_*.v >/dev/null 2>&1 \
	  || { echo "FAIL ffe_pick.build: no IHP SRAM models in $(FFE_PICK_SRAMS)"; exit 1; }
	@iverilog -g2012 -DSYNTHESIS -DFUNCTIONAL -gno-specify -s ffe_pick_tb -o $(FFE_PICK_BUILD)/tb.vvp \
	  $(FFE_PICK_RTL) dv/ffe_pick/ffe_pick_tb.sv $(FFE_PICK_SRAMS)/RM_IHPSG13_*.v >$(FFE_PICK_BUILD)/build.log 2>&1 \
	  || { grep -v 'sorry:' $(FFE_PICK_BUILD)/build.log | head -n 20; echo "FAIL ffe_pick.build: Icarus compile failed"; exit 1; }

# Run each test in its own simulation
test-ffe_pick: build-ffe_pick
	@echo "ffe_pick: running $(words $(FFE_PICK_TESTS)) tests"
	@for test in $(FFE_PICK_TESTS); do \
	  vvp -n $(FFE_PICK_BUILD)/tb.vvp +test=$$test >$(FFE_PICK_BUILD)/$$test.log 2>&1; \
	  grep -q -E "^(PASS|FAIL) ffe_pick\.$$test" $(FFE_PICK_BUILD)/$$test.log \
	    || echo "FAIL ffe_pick.$$test: simulation ended without a result" >>$(FFE_PICK_BUILD)/$$test.log; \
	  grep -E '^ffe_pick: output x' $(FFE_PICK_BUILD)/$$test.log; \
	  grep -E "^(PASS|FAIL) " $(FFE_PICK_BUILD)/$$test.log; \
	done
	@! grep -h -E '^FAIL ' $(addprefix $(FFE_PICK_BUILD)/,$(addsuffix .log,$(FFE_PICK_TESTS))) >/dev/null
