rtl/pkg/mrl_pkg.sv
rtl/common/mrl_ram_1p_macro.sv
rtl/common/mrl_ram_1p.sv
rtl/loop/mrl_loop_pkg.sv
rtl/loop/mrl_loop_math_pkg.sv
rtl/common/mrl_cordic.sv
rtl/common/mrl_divider.sv
rtl/loop/mrl_loop_mult.sv
rtl/loop/mrl_loop_bit_fifo.sv
rtl/loop/mrl_loop_detect.sv
rtl/loop/mrl_loop_operands.sv
rtl/loop/mrl_loop_filter.sv
rtl/loop/mrl_loop_shared.sv
rtl/loop/mrl_loop_engine.sv
rtl/loop/mrl_loop.sv
