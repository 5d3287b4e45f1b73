// Time-transfer core pins

interface tts_if;
  timeunit 1ns; timeprecision 1fs;

  // clocks and resets
  logic clk;
  logic rst_n;
  logic clk_dmtd;
  logic dmtd_rst_n;
  logic clk_ref;
  logic ref_rst_n;

  // marks and outputs
  logic tx_mark;
  logic rx_mark;
  logic pps_in;
  logic irq;
  logic pps;
  logic [19:0] pps_fine;
  logic [47:0] tod_sec;
  logic [29:0] tod_ns;
  logic tod_valid;
  logic signed [23:0] dco_word;
  logic dco_valid;

  // servo events at the time-of-day inputs, driven by the probe
  logic probe_bound;
  logic signed [31:0] servo_rate;
  logic servo_step;
  logic signed [47:0] servo_step_offset;
endinterface
