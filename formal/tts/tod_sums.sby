[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D FORMAL_SUMS_ONLY -U SYNTHESIS --top mrl_tts_tod_env mrl_tts_pkg.sv mrl_tts_tod_count.sv mrl_tts_tod.sv mrl_tts_tod_env.sv
prep -top mrl_tts_tod_env

[files]
rtl/tts/mrl_tts_pkg.sv
rtl/tts/mrl_tts_tod_count.sv
rtl/tts/mrl_tts_tod.sv
formal/tts/mrl_tts_tod_env.sv
