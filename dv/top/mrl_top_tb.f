dv/coverage/mrl_cover_pkg.sv
dv/common/mrl_signal_pkg.sv
dv/common/mrl_model_pkg.sv
dv/common/mrl_apb_if.sv
dv/common/mrl_apb_pkg.sv
dv/common/mrl_reg_pkg.sv
dv/common/mrl_monitor_pkg.sv
dv/coverage/mrl_pin_cover.sv
dv/top/mrl_top_if.sv
dv/top/mrl_corr_probe.sv
dv/top/mrl_init_monitor_pkg.sv
dv/top/mrl_loop_probe.sv
dv/top/mrl_time_deposit_pkg.sv
dv/top/mrl_time_deposit.sv
dv/top/mrl_top_env_pkg.sv
dv/top/mrl_top_test_pkg.sv
dv/top/mrl_top_tb.sv
dv/common/mrl_regs_dpi.c
