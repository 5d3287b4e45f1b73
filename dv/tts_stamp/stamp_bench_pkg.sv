// Timestamp bench types and helpers

package stamp_bench_pkg;
  import mrl_tts_pkg::*;

  `include "stamp_rng.svh"

  // Register addresses
  localparam logic [REG_ADDR_W-1:0] TS_CTRL = 12'h200;
  localparam logic [REG_ADDR_W-1:0] TS_STATUS = 12'h204;
  localparam logic [REG_ADDR_W-1:0] TS_POP = 12'h208;
  localparam logic [REG_ADDR_W-1:0] TS_NS = 12'h20C;
  localparam logic [REG_ADDR_W-1:0] TS_SEC_LO = 12'h210;
  localparam logic [REG_ADDR_W-1:0] TS_SEC_HI = 12'h214;
  localparam logic [REG_ADDR_W-1:0] TS_LOST = 12'h218;
  localparam logic [REG_ADDR_W-1:0] TX_DELAY = 12'h21C;
  localparam logic [REG_ADDR_W-1:0] RX_DELAY = 12'h220;
  localparam logic [REG_ADDR_W-1:0] PULSE_DELAY = 12'h224;
  localparam logic [REG_ADDR_W-1:0] PULSE_CORR = 12'h228;

  // One mark the bench expects a stamp for
  typedef struct {
    longint mark_fs;
    longint cycle;
    bit     rise_first;
    bit     fine_expected;
    bit     coarse_expected;
    longint delay;
  } mark_t;

  // One entry read from the FIFO
  typedef struct {
    int     source;
    bit     fine;
    int     seq;
    longint sec;
    longint ns;
    longint frac;
  } entry_t;

  // A time in whole seconds and 2^-32 ns
  typedef struct {
    longint sec;
    longint ns;
    longint frac;
  } tod_t;

  // Normalize a time of day plus an offset in 2^-16 ns with one carry or borrow, as the unit does
  function automatic tod_t add_offset(tod_t base, longint offset, longint second);
    longint value;
    longint span;
    tod_t   result;
    span = second <<< 16;
    value = (base.ns <<< 16) + (base.frac >>> 16) + offset;
    result.sec = base.sec;
    if (value < 0) begin
      value += span;
      result.sec -= 1;
    end else if (value >= span) begin
      value -= span;
      result.sec += 1;
    end
    result.sec  = result.sec & 64'hFFFF_FFFF_FFFF;
    result.ns   = value >>> 16;
    result.frac = (value & 64'hFFFF) <<< 16;
    return result;
  endfunction

  // Difference a - b in ns
  function automatic real difference_ns(tod_t a, tod_t b, longint second);
    return real'((a.sec - b.sec) * second + (a.ns - b.ns)) + real'(a.frac - b.frac) / 4294967296.0;
  endfunction

endpackage
