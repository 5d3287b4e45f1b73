// Time-transfer core bench classes

package tts_bench_pkg;
  timeunit 1ns; timeprecision 1fs;
  import mrl_apb_pkg::*;

  `include "tts_regs.svh"
  `include "tts_rng.svh"
  `include "tts_clocks.svh"
  `include "tts_model.svh"
  `include "tts_servo_model.svh"
  `include "tts_board.svh"
  `include "tts_firmware.svh"
  `include "tts_env.svh"
  `include "tts_test.svh"
endpackage
