[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top mrl_acq_ctrl mrl_sram_512x64_stub.sv mrl_pkg.sv mrl_acq_pkg.sv mrl_ram_1p_macro.sv mrl_ram_1p.sv mrl_acq_mul.sv mrl_acq_cand.sv mrl_acq_leak.sv mrl_acq_xcorr_line.sv mrl_acq_xcorr_decide.sv mrl_acq_xcorr.sv mrl_acq_capture.sv mrl_acq_decide.sv mrl_acq_plan.sv mrl_acq_judge.sv mrl_acq_ctrl.sv
cutpoint -blackbox
prep -top mrl_acq_ctrl

[files]
formal/acq/mrl_sram_512x64_stub.sv
rtl/pkg/mrl_pkg.sv
rtl/acq/mrl_acq_pkg.sv
rtl/common/mrl_ram_1p_macro.sv
rtl/common/mrl_ram_1p.sv
rtl/acq/mrl_acq_mul.sv
rtl/acq/mrl_acq_cand.sv
rtl/acq/mrl_acq_leak.sv
rtl/acq/mrl_acq_xcorr_line.sv
rtl/acq/mrl_acq_xcorr_decide.sv
rtl/acq/mrl_acq_xcorr.sv
rtl/acq/mrl_acq_capture.sv
rtl/acq/mrl_acq_decide.sv
rtl/acq/mrl_acq_plan.sv
rtl/acq/mrl_acq_judge.sv
rtl/acq/mrl_acq_ctrl.sv
