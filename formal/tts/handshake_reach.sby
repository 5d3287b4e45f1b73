[options]
mode cover
depth 60
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G WIDTH=6 --top mrl_cdc_handshake mrl_sync.sv mrl_cdc_handshake.sv
read_verilog -formal -sv -DMRL_RATIO_BOUND mrl_cdc_handshake_check.sv
chparam -set PAYLOAD_W 4 mrl_cdc_handshake_check
prep -top mrl_cdc_handshake_check

[files]
rtl/common/mrl_sync.sv
rtl/common/mrl_cdc_handshake.sv
formal/tts/mrl_cdc_handshake_check.sv
