rtl/pkg/mrl_pkg.sv
rtl/acq/mrl_acq_pkg.sv
rtl/common/mrl_ram_1p_macro.sv
rtl/common/mrl_ram_1p.sv
rtl/common/mrl_ram_2p_macro.sv
rtl/common/mrl_ram_2p.sv
rtl/fft/mrl_fft_twiddle_pkg.sv
rtl/fft/mrl_fft_delay.sv
rtl/fft/mrl_fft_butterfly.sv
rtl/fft/mrl_fft_twiddle_mult.sv
rtl/fft/mrl_fft.sv
rtl/acq/mrl_acq_mul.sv
rtl/acq/mrl_acq_code_gen.sv
rtl/acq/mrl_acq_replica_gen.sv
rtl/acq/mrl_acq_tag_fifo.sv
rtl/acq/mrl_acq_feed.sv
rtl/acq/mrl_acq_spectrum.sv
rtl/acq/mrl_acq_reorder.sv
rtl/acq/mrl_acq_peak.sv
rtl/acq/mrl_acq_power.sv
rtl/acq/mrl_acq_results.sv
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
rtl/acq/mrl_acq.sv
