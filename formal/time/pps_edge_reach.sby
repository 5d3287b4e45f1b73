[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D FORMAL_DELTA -D FORMAL_TARGET -D FORMAL_SPAN -D FORMAL_FIRE -D FORMAL_ENABLE -D FORMAL_DECISION -D FORMAL_SCHEDULE -D FORMAL_PULSE -D FORMAL_EDGE -U SYNTHESIS --top mrl_time mrl_pkg.sv mrl_time_pkg.sv mrl_sync.sv mrl_time_base.sv mrl_time_pps.sv mrl_time_event.sv mrl_time.sv
prep -top mrl_time

[files]
rtl/pkg/mrl_pkg.sv
rtl/common/mrl_sync.sv
rtl/time/mrl_time_pkg.sv
rtl/time/mrl_time_base.sv
rtl/time/mrl_time_pps.sv
rtl/time/mrl_time_event.sv
rtl/time/mrl_time.sv
