[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top mrl_tts_stamp_fifo_env mrl_tts_pkg.sv mrl_ram_2p.sv mrl_tts_stamp_fifo.sv mrl_tts_stamp_fifo_env.sv
prep -top mrl_tts_stamp_fifo_env

[files]
rtl/tts/mrl_tts_pkg.sv
rtl/common/mrl_ram_2p.sv
rtl/tts/mrl_tts_stamp_fifo.sv
formal/tts/mrl_tts_stamp_fifo_env.sv
