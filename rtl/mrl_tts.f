rtl/tts/mrl_tts_pkg.sv
rtl/common/mrl_ram_2p_macro.sv
rtl/common/mrl_ram_2p.sv
rtl/common/mrl_sync.sv
rtl/common/mrl_sync_fall.sv
rtl/common/mrl_cdc_handshake.sv
rtl/tts/mrl_tts_dmtd_beat.sv
rtl/tts/mrl_tts_dmtd_phase.sv
rtl/tts/mrl_tts_dmtd_regs.sv
rtl/tts/mrl_tts_dmtd.sv
rtl/tts/mrl_tts_tod_count.sv
rtl/tts/mrl_tts_tod.sv
rtl/tts/mrl_tts_stamp_ref.sv
rtl/tts/mrl_tts_stamp_rx.sv
rtl/tts/mrl_tts_stamp_phase.sv
rtl/tts/mrl_tts_stamp_pulse.sv
rtl/tts/mrl_tts_stamp_sum.sv
rtl/tts/mrl_tts_stamp_math.sv
rtl/tts/mrl_tts_stamp_stage.sv
rtl/tts/mrl_tts_stamp_fifo.sv
rtl/tts/mrl_tts_stamp.sv
rtl/tts/mrl_tts_servo_mult.sv
rtl/tts/mrl_tts_servo_filter.sv
rtl/tts/mrl_tts_servo.sv
rtl/tts/mrl_tts_csr.sv
rtl/tts/mrl_tts.sv
