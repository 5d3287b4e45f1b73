// Time-transfer core types and constants

package mrl_tts_pkg;

  // Time of day
  localparam int SEC_W = 48;
  localparam int NS_W = 30;
  localparam int FRAC_W = 32;
  localparam int STAMP_FRAC_W = 16;
  localparam int INCR_NS_W = 4;
  localparam int ADDEND_W = INCR_NS_W + FRAC_W;
  localparam int RESIDUAL_W = 20;
  localparam logic [NS_W-1:0] SECOND_NS = NS_W'(1_000_000_000);
  localparam logic [NS_W-1:0] SECOND_NS_MIN = NS_W'(1_000);

  // Signed offsets in 2^-16 ns
  localparam int OFFSET_W = 48;

  // DDMTD
  localparam int DMTD_K_MIN = 10;
  localparam int DMTD_K_MAX = 16;
  localparam int DMTD_M_MAX = 8;
  localparam int DMTD_COUNT_W = 24;
  localparam int PERIOD_W = 18;
  localparam int PHASE_W = 16;
  localparam int DELTA_W = 18;
  localparam int UNWRAP_W = 48;
  localparam int DMTD_SEQ_W = 8;
  localparam int GLITCH_W = 8;

  // Timestamps
  localparam int TS_DEPTH = 16;
  localparam int TS_LEVEL_W = $clog2(TS_DEPTH + 1);
  localparam int TS_SEQ_W = 8;
  localparam int TS_LOST_W = 8;

  // Servo
  localparam int GAIN_MANT_W = 16;
  localparam int GAIN_SHIFT_W = 6;
  localparam int ERROR_W = 48;
  localparam int OUT_W = 32;
  localparam int INTEG_FRAC_W = 16;
  localparam int INTEG_W = OUT_W + INTEG_FRAC_W;
  localparam int DCO_W = 24;

  // Register port
  localparam int REG_ADDR_W = 12;
  localparam int REG_DATA_W = 32;

  // Region bases in the 4 KiB map
  localparam logic [REG_ADDR_W-1:0] REGION_CSR = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REGION_TOD = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REGION_STAMP = 12'h200;
  localparam logic [REG_ADDR_W-1:0] REGION_SERVO = 12'h300;
  localparam logic [REG_ADDR_W-1:0] REGION_DMTD = 12'h400;

  // Interrupt sources
  localparam int IRQ_TS_READY = 0;
  localparam int IRQ_TS_OVERFLOW = 1;
  localparam int IRQ_SERVO_STATE = 2;
  localparam int IRQ_LOCK_GAINED = 3;
  localparam int IRQ_LOCK_LOST = 4;
  localparam int IRQ_HOLD_ENTERED = 5;
  localparam int IRQ_HOLD_LEFT = 6;
  localparam int IRQ_REF_LOST = 7;
  localparam int IRQ_HELPER_MISMATCH = 8;
  localparam int IRQ_PULSE_MISSING = 9;
  localparam int IRQ_PPS_OUT = 10;
  localparam int IRQ_PULSE_IN = 11;
  localparam int IRQ_SERVO_STEP = 12;
  localparam int IRQ_SLEW_DONE = 13;
  localparam int IRQ_W = 14;

  // Time of day at a cycle, stamp precision
  typedef struct packed {
    logic [SEC_W-1:0]        sec;
    logic [NS_W-1:0]         ns;
    logic [STAMP_FRAC_W-1:0] frac;
  } tts_time_t;

  // Register access from the APB slave to one region
  typedef struct packed {
    logic                  write;
    logic                  read;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } tts_reg_req_t;

  // Register answer of one region
  typedef struct packed {
    logic [REG_DATA_W-1:0] rdata;
    logic                  refused;
  } tts_reg_rsp_t;

  // DDMTD result, one per reference beat
  typedef struct packed {
    logic [DMTD_SEQ_W-1:0]      seq;
    logic signed [PHASE_W-1:0]  phase;
    logic signed [DELTA_W-1:0]  delta;
    logic                       average_valid;
    logic signed [UNWRAP_W-1:0] average;
    logic [PERIOD_W-1:0]        ref_period;
    logic [PERIOD_W-1:0]        local_period;
    logic                       mismatch;
    logic                       local_range;
  } tts_dmtd_result_t;

  // Timestamp sources
  typedef enum logic [1:0] {
    TS_TX    = 2'd0,
    TS_RX    = 2'd1,
    TS_PULSE = 2'd2
  } tts_source_e;

  // Timestamp FIFO entry
  typedef struct packed {
    tts_source_e         source;
    logic                fine;
    logic [TS_SEQ_W-1:0] seq;
    tts_time_t           stamp;
  } tts_stamp_t;

  // Servo states
  typedef enum logic [1:0] {
    SERVO_IDLE     = 2'd0,
    SERVO_TRACK    = 2'd1,
    SERVO_LOCKED   = 2'd2,
    SERVO_HOLDOVER = 2'd3
  } tts_servo_state_e;

  // Servo measurement sources
  typedef enum logic [1:0] {
    SOURCE_DMTD     = 2'd0,
    SOURCE_PULSE    = 2'd1,
    SOURCE_FIRMWARE = 2'd2
  } tts_servo_source_e;

endpackage
