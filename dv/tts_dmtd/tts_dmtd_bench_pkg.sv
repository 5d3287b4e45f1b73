// DDMTD bench classes

package tts_dmtd_bench_pkg;
  import mrl_tts_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  `include "tts_dmtd_rng.svh"
  `include "tts_dmtd_clock.svh"
  `include "tts_dmtd_driver.svh"
  `include "tts_dmtd_model.svh"
  `include "tts_dmtd_bench.svh"
endpackage
