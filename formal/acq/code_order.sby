[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top mrl_acq_ctrl mrl_pkg.sv mrl_acq_pkg.sv mrl_acq_mul.sv mrl_acq_xcorr.sv mrl_acq_capture.sv mrl_acq_decide.sv mrl_acq_ctrl.sv
prep -top mrl_acq_ctrl

[files]
rtl/pkg/mrl_pkg.sv
rtl/acq/mrl_acq_pkg.sv
rtl/acq/mrl_acq_mul.sv
rtl/acq/mrl_acq_xcorr.sv
rtl/acq/mrl_acq_capture.sv
rtl/acq/mrl_acq_decide.sv
rtl/acq/mrl_acq_ctrl.sv
