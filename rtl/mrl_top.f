rtl/pkg/mrl_pkg.sv
rtl/corr/mrl_corr_pkg.sv
rtl/loop/mrl_loop_pkg.sv
rtl/loop/mrl_loop_math_pkg.sv
rtl/acq/mrl_acq_pkg.sv
rtl/fft/mrl_fft_twiddle_pkg.sv
rtl/ffe/mrl_ffe_pkg.sv
rtl/time/mrl_time_pkg.sv
rtl/common/mrl_ram_1p_macro.sv
rtl/common/mrl_ram_2p_macro.sv
rtl/common/mrl_ram_1p.sv
rtl/common/mrl_ram_2p.sv
rtl/fe/mrl_fe_mixer.sv
rtl/fe/mrl_fe_resampler.sv
rtl/fe/mrl_fe_snap_ctrl.sv
rtl/fe/mrl_fe_snap_ram.sv
rtl/fe/mrl_fe.sv
rtl/corr/mrl_code_gen.sv
rtl/corr/mrl_corr_channel.sv
rtl/corr/mrl_corr_lane.sv
rtl/corr/mrl_corr.sv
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
rtl/ffe/mrl_ffe_mult.sv
rtl/ffe/mrl_ffe_sqrt.sv
rtl/ffe/mrl_ffe_start.sv
rtl/ffe/mrl_ffe_dump.sv
rtl/ffe/mrl_ffe.sv
rtl/common/mrl_sync.sv
rtl/time/mrl_time_base.sv
rtl/time/mrl_time_pps.sv
rtl/time/mrl_time_event.sv
rtl/time/mrl_time.sv
rtl/csr/mrl_csr_meas.sv
rtl/csr/mrl_csr_loop.sv
rtl/csr/mrl_csr_acq.sv
rtl/csr/mrl_csr_ffe.sv
rtl/csr/mrl_csr_event.sv
rtl/csr/mrl_csr_channel.sv
rtl/csr/mrl_csr.sv
rtl/top/mrl_top.sv
