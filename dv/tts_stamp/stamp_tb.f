dv/tts_stamp/stamp_bench_pkg.sv
dv/tts_stamp/stamp_tb.sv
