rtl/tts/mrl_tts_pkg.sv
rtl/common/mrl_sync.sv
rtl/common/mrl_cdc_handshake.sv
rtl/tts/mrl_tts_dmtd_beat.sv
rtl/tts/mrl_tts_dmtd_phase.sv
rtl/tts/mrl_tts_dmtd_regs.sv
rtl/tts/mrl_tts_dmtd.sv
rtl/tts/mrl_tts_tod.sv
rtl/tts/mrl_tts_stamp.sv
rtl/tts/mrl_tts_servo.sv
rtl/tts/mrl_tts_csr.sv
rtl/tts/mrl_tts.sv
