// Servo bench package

package servo_bench_pkg;
  import mrl_tts_pkg::*;

  // Register offsets
  localparam bit [11:0] SERVO_CTRL = 12'h300;
  localparam bit [11:0] SERVO_STATE = 12'h304;
  localparam bit [11:0] SERVO_KP = 12'h308;
  localparam bit [11:0] SERVO_KI = 12'h30C;
  localparam bit [11:0] SERVO_OUT_LIMIT = 12'h310;
  localparam bit [11:0] SERVO_INT_LIMIT = 12'h314;
  localparam bit [11:0] SERVO_SETPOINT = 12'h318;
  localparam bit [11:0] SERVO_SETPOINT_SLEW = 12'h31C;
  localparam bit [11:0] SERVO_STEP_THRESHOLD = 12'h320;
  localparam bit [11:0] SERVO_LOCK_THRESHOLD = 12'h324;
  localparam bit [11:0] SERVO_UNLOCK_THRESHOLD = 12'h328;
  localparam bit [11:0] SERVO_COUNTS = 12'h32C;
  localparam bit [11:0] SERVO_PRESET = 12'h330;
  localparam bit [11:0] SERVO_FW_ERROR_LO = 12'h334;
  localparam bit [11:0] SERVO_FW_ERROR_HI = 12'h338;
  localparam bit [11:0] SERVO_FW_TIMEOUT = 12'h33C;
  localparam bit [11:0] SERVO_PULSE_TIMEOUT = 12'h340;
  localparam bit [11:0] SERVO_DMTD_TIMEOUT = 12'h344;
  localparam bit [11:0] SERVO_OUT = 12'h348;
  localparam bit [11:0] SERVO_ERROR = 12'h34C;
  localparam bit [11:0] SERVO_AVERAGE = 12'h350;
  localparam bit [11:0] SERVO_INTEG = 12'h354;
  localparam bit [11:0] SERVO_UPDATES = 12'h358;

  // Fields
  localparam int SRC_DMTD = 0;
  localparam int SRC_PULSE = 1;
  localparam int SRC_FIRMWARE = 2;
  localparam bit [31:0] CTRL_RATE = 32'h04;
  localparam bit [31:0] CTRL_RUN = 32'h10;
  localparam bit [31:0] CTRL_HOLD = 32'h20;
  localparam bit [31:0] CTRL_STEP = 32'h40;
  localparam int ST_IDLE = 0;
  localparam int ST_TRACK = 1;
  localparam int ST_LOCKED = 2;
  localparam int ST_HOLDOVER = 3;
  localparam bit [31:0] STATE_DMTD_FAULT = 32'h100;
  localparam bit [31:0] STATE_PULSE_FAULT = 32'h200;
  localparam bit [31:0] STATE_FW_FAULT = 32'h400;
  localparam bit [31:0] STATE_STEP_RANGE = 32'h800;
  localparam bit [31:0] STATE_STEP_USED = 32'h1000;

  // Interrupt event outputs, in the bench's own order
  localparam int EV_STATE = 0;
  localparam int EV_LOCK_GAINED = 1;
  localparam int EV_LOCK_LOST = 2;
  localparam int EV_HOLD_ENTERED = 3;
  localparam int EV_HOLD_LEFT = 4;
  localparam int EV_PULSE_MISSING = 5;
  localparam int EV_STEP = 6;
  localparam int EV_COUNT = 7;

  // Timing from the servo design document
  localparam int COMMIT_STEP = 18;
  localparam int LATENCY = 19;

  // Inputs of one cycle
  typedef struct {
    bit               rst_n;
    tts_reg_req_t     setup;
    tts_reg_req_t     req;
    bit               dmtd_valid;
    tts_dmtd_result_t dmtd_result;
    bit               dmtd_lost;
    bit               dmtd_mismatch;
    bit               pulse_valid;
    tts_time_t        pulse_stamp;
    bit [29:0]        second;
    bit [29:0]        second_next;
  } servo_in_t;

  // One update as the specification computes it
  typedef struct {
    longint error;
    longint error_sat;
    longint target;
    longint cycles;
    longint integ;
    longint y;
    longint out;
    longint average;
    bit     clamped;
    bit     step_over;
    bit     in_range;
    bit     lock_in;
    bit     unlock;
  } servo_result_t;

  `include "servo_rng.svh"
  `include "servo_model.svh"
  `include "servo_plant.svh"
  `include "servo_bench.svh"
  `include "servo_tests.svh"
endpackage
