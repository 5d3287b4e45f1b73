dv/coverage/mrl_cover_pkg.sv
dv/common/mrl_signal_pkg.sv
dv/common/mrl_apb_if.sv
dv/common/mrl_apb_pkg.sv
dv/common/mrl_reg_pkg.sv
dv/coverage/mrl_pin_cover.sv
dv/e2e/mrl_e2e_if.sv
dv/e2e/mrl_e2e_obs_pkg.sv
dv/e2e/mrl_e2e_probe.sv
dv/e2e/mrl_e2e_env_pkg.sv
dv/e2e/mrl_e2e_test_pkg.sv
dv/e2e/mrl_e2e_tb.sv
dv/common/mrl_regs_dpi.c
