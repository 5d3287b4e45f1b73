rtl/pkg/mrl_pkg.sv
rtl/acq/mrl_acq_pkg.sv
rtl/loop/mrl_loop_pkg.sv
rtl/ffe/mrl_ffe_pkg.sv
rtl/common/mrl_ram_1p_macro.sv
rtl/common/mrl_ram_1p.sv
rtl/common/mrl_cordic.sv
rtl/common/mrl_divider.sv
rtl/ffe/mrl_ffe_mult.sv
rtl/ffe/mrl_ffe_sqrt.sv
rtl/ffe/mrl_ffe_start.sv
rtl/ffe/mrl_ffe_dump.sv
rtl/ffe/mrl_ffe.sv
