// Register offsets and fields

// Global
localparam bit [11:0] ID = 12'h000;
localparam bit [11:0] VERSION = 12'h004;
localparam bit [11:0] SCRATCH = 12'h008;
localparam bit [11:0] INT_STATUS = 12'h010;
localparam bit [11:0] INT_ENABLE = 12'h014;
localparam bit [11:0] INT_PENDING = 12'h018;

// Time of day and PPS
localparam bit [11:0] TOD_INCR_NS = 12'h100;
localparam bit [11:0] TOD_INCR_FRAC = 12'h104;
localparam bit [11:0] TOD_RATE = 12'h108;
localparam bit [11:0] TOD_SECOND = 12'h10C;
localparam bit [11:0] TOD_NS = 12'h110;
localparam bit [11:0] TOD_SEC_LO = 12'h114;
localparam bit [11:0] TOD_SEC_HI = 12'h118;
localparam bit [11:0] TOD_FRAC = 12'h11C;
localparam bit [11:0] TOD_SHADOW_NS = 12'h120;
localparam bit [11:0] TOD_SHADOW_SEC_LO = 12'h124;
localparam bit [11:0] TOD_SHADOW_SEC_HI = 12'h128;
localparam bit [11:0] TOD_SHADOW_FRAC = 12'h12C;
localparam bit [11:0] TOD_COMMIT = 12'h130;
localparam bit [11:0] TOD_SLEW_LO = 12'h134;
localparam bit [11:0] TOD_SLEW_HI = 12'h138;
localparam bit [11:0] TOD_SLEW_RATE = 12'h13C;
localparam bit [11:0] TOD_SLEW_COMMIT = 12'h140;
localparam bit [11:0] TOD_STATUS = 12'h144;
localparam bit [11:0] TOD_SLEW_REMAIN = 12'h148;
localparam bit [11:0] PPS_CTRL = 12'h150;
localparam bit [11:0] PPS_WIDTH = 12'h154;
localparam bit [11:0] PPS_RESIDUAL = 12'h158;
localparam bit [11:0] PPS_SEC_LO = 12'h15C;
localparam bit [11:0] PPS_SEC_HI = 12'h160;
localparam bit [11:0] PPS_COUNT = 12'h164;
localparam bit [11:0] PPS_SKIPPED = 12'h168;

// Timestamps
localparam bit [11:0] TS_CTRL = 12'h200;
localparam bit [11:0] TS_STATUS = 12'h204;
localparam bit [11:0] TS_POP = 12'h208;
localparam bit [11:0] TS_NS = 12'h20C;
localparam bit [11:0] TS_SEC_LO = 12'h210;
localparam bit [11:0] TS_SEC_HI = 12'h214;
localparam bit [11:0] TS_LOST = 12'h218;
localparam bit [11:0] TX_DELAY = 12'h21C;
localparam bit [11:0] RX_DELAY = 12'h220;
localparam bit [11:0] PULSE_DELAY = 12'h224;
localparam bit [11:0] PULSE_CORR = 12'h228;

// Servo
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

// DDMTD
localparam bit [11:0] DMTD_CTRL = 12'h400;
localparam bit [11:0] DMTD_STATUS = 12'h404;
localparam bit [11:0] DMTD_PHASE = 12'h408;
localparam bit [11:0] DMTD_DELTA = 12'h40C;
localparam bit [11:0] DMTD_AVERAGE_LO = 12'h410;
localparam bit [11:0] DMTD_AVERAGE_HI = 12'h414;
localparam bit [11:0] DMTD_REF_PERIOD = 12'h418;
localparam bit [11:0] DMTD_LOCAL_PERIOD = 12'h41C;
localparam bit [11:0] DMTD_LOST_COUNT = 12'h420;

// Access kinds
typedef enum bit [1:0] {
  ACCESS_RW,
  ACCESS_R,
  ACCESS_W,
  ACCESS_W1C
} access_e;

typedef struct packed {
  bit [11:0] address;
  access_e access;
  bit [31:0] reset;
  bit [31:0] mask;
} reg_info_t;

// Every register with its access, reset value and writable bits
localparam int NUM_REGS = 75;
localparam reg_info_t REG_TABLE[NUM_REGS] = '{
    '{ID, ACCESS_R, 32'h4D54_5453, 32'h0},
    '{VERSION, ACCESS_R, 32'h0001_0000, 32'h0},
    '{SCRATCH, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{INT_STATUS, ACCESS_W1C, 32'h0, 32'h3FFF},
    '{INT_ENABLE, ACCESS_RW, 32'h0, 32'h3FFF},
    '{INT_PENDING, ACCESS_R, 32'h0, 32'h0},
    '{TOD_INCR_NS, ACCESS_RW, 32'd8, 32'hF},
    '{TOD_INCR_FRAC, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{TOD_RATE, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{TOD_SECOND, ACCESS_RW, 32'd1_000_000_000, 32'h3FFF_FFFF},
    '{TOD_NS, ACCESS_R, 32'h0, 32'h0},
    '{TOD_SEC_LO, ACCESS_R, 32'h0, 32'h0},
    '{TOD_SEC_HI, ACCESS_R, 32'h0, 32'h0},
    '{TOD_FRAC, ACCESS_R, 32'h0, 32'h0},
    '{TOD_SHADOW_NS, ACCESS_RW, 32'h0, 32'h3FFF_FFFF},
    '{TOD_SHADOW_SEC_LO, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{TOD_SHADOW_SEC_HI, ACCESS_RW, 32'h0, 32'hFFFF},
    '{TOD_SHADOW_FRAC, ACCESS_RW, 32'h0, 32'hFFFF},
    '{TOD_COMMIT, ACCESS_W, 32'h0, 32'h3},
    '{TOD_SLEW_LO, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{TOD_SLEW_HI, ACCESS_RW, 32'h0, 32'hFFFF},
    '{TOD_SLEW_RATE, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{TOD_SLEW_COMMIT, ACCESS_W, 32'h0, 32'h3},
    '{TOD_STATUS, ACCESS_R, 32'h0, 32'h0},
    '{TOD_SLEW_REMAIN, ACCESS_R, 32'h0, 32'h0},
    '{PPS_CTRL, ACCESS_RW, 32'h0, 32'h1},
    '{PPS_WIDTH, ACCESS_RW, 32'd12_500_000, 32'hFFFF_FFFF},
    '{PPS_RESIDUAL, ACCESS_R, 32'h0, 32'h0},
    '{PPS_SEC_LO, ACCESS_R, 32'h0, 32'h0},
    '{PPS_SEC_HI, ACCESS_R, 32'h0, 32'h0},
    '{PPS_COUNT, ACCESS_R, 32'h0, 32'h0},
    '{PPS_SKIPPED, ACCESS_R, 32'h0, 32'h0},
    '{TS_CTRL, ACCESS_RW, 32'h0000_0100, 32'h1F07},
    '{TS_STATUS, ACCESS_W1C, 32'h0, 32'h100},
    '{TS_POP, ACCESS_R, 32'h0, 32'h0},
    '{TS_NS, ACCESS_R, 32'h0, 32'h0},
    '{TS_SEC_LO, ACCESS_R, 32'h0, 32'h0},
    '{TS_SEC_HI, ACCESS_R, 32'h0, 32'h0},
    '{TS_LOST, ACCESS_R, 32'h0, 32'h0},
    '{TX_DELAY, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{RX_DELAY, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{PULSE_DELAY, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{PULSE_CORR, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_CTRL, ACCESS_RW, 32'h0, 32'h77},
    '{SERVO_STATE, ACCESS_R, 32'h100, 32'h0},
    '{SERVO_KP, ACCESS_RW, 32'h0, 32'h3F_FFFF},
    '{SERVO_KI, ACCESS_RW, 32'h0, 32'h3F_FFFF},
    '{SERVO_OUT_LIMIT, ACCESS_RW, 32'h007F_FFFF, 32'h7FFF_FFFF},
    '{SERVO_INT_LIMIT, ACCESS_RW, 32'h007F_FFFF, 32'h7FFF_FFFF},
    '{SERVO_SETPOINT, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_SETPOINT_SLEW, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_STEP_THRESHOLD, ACCESS_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF},
    '{SERVO_LOCK_THRESHOLD, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_UNLOCK_THRESHOLD, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_COUNTS, ACCESS_RW, 32'h0008_0808, 32'hF_FFFF},
    '{SERVO_PRESET, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_FW_ERROR_LO, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
    '{SERVO_FW_ERROR_HI, ACCESS_RW, 32'h0, 32'hFFFF},
    '{SERVO_FW_TIMEOUT, ACCESS_RW, 32'd125_000_000, 32'hFFFF_FFFF},
    '{SERVO_PULSE_TIMEOUT, ACCESS_RW, 32'd137_500_000, 32'hFFFF_FFFF},
    '{SERVO_DMTD_TIMEOUT, ACCESS_RW, 32'd262_144, 32'hFFFF_FFFF},
    '{SERVO_OUT, ACCESS_R, 32'h0, 32'h0},
    '{SERVO_ERROR, ACCESS_R, 32'h0, 32'h0},
    '{SERVO_AVERAGE, ACCESS_R, 32'h0, 32'h0},
    '{SERVO_INTEG, ACCESS_R, 32'h0, 32'h0},
    '{SERVO_UPDATES, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_CTRL, ACCESS_RW, 32'h0004_00A0, 32'hFF_F1F1},
    '{DMTD_STATUS, ACCESS_R, 32'h3, 32'h0},
    '{DMTD_PHASE, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_DELTA, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_AVERAGE_LO, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_AVERAGE_HI, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_REF_PERIOD, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_LOCAL_PERIOD, ACCESS_R, 32'h0, 32'h0},
    '{DMTD_LOST_COUNT, ACCESS_R, 32'h0, 32'h0}
};

function automatic string reg_name(bit [11:0] address);
  case (address)
    ID: return "ID";
    VERSION: return "VERSION";
    SCRATCH: return "SCRATCH";
    INT_STATUS: return "INT_STATUS";
    INT_ENABLE: return "INT_ENABLE";
    INT_PENDING: return "INT_PENDING";
    TOD_INCR_NS: return "TOD_INCR_NS";
    TOD_INCR_FRAC: return "TOD_INCR_FRAC";
    TOD_RATE: return "TOD_RATE";
    TOD_SECOND: return "TOD_SECOND";
    TOD_NS: return "TOD_NS";
    TOD_SEC_LO: return "TOD_SEC_LO";
    TOD_SEC_HI: return "TOD_SEC_HI";
    TOD_FRAC: return "TOD_FRAC";
    TOD_SHADOW_NS: return "TOD_SHADOW_NS";
    TOD_SHADOW_SEC_LO: return "TOD_SHADOW_SEC_LO";
    TOD_SHADOW_SEC_HI: return "TOD_SHADOW_SEC_HI";
    TOD_SHADOW_FRAC: return "TOD_SHADOW_FRAC";
    TOD_COMMIT: return "TOD_COMMIT";
    TOD_SLEW_LO: return "TOD_SLEW_LO";
    TOD_SLEW_HI: return "TOD_SLEW_HI";
    TOD_SLEW_RATE: return "TOD_SLEW_RATE";
    TOD_SLEW_COMMIT: return "TOD_SLEW_COMMIT";
    TOD_STATUS: return "TOD_STATUS";
    TOD_SLEW_REMAIN: return "TOD_SLEW_REMAIN";
    PPS_CTRL: return "PPS_CTRL";
    PPS_WIDTH: return "PPS_WIDTH";
    PPS_RESIDUAL: return "PPS_RESIDUAL";
    PPS_SEC_LO: return "PPS_SEC_LO";
    PPS_SEC_HI: return "PPS_SEC_HI";
    PPS_COUNT: return "PPS_COUNT";
    PPS_SKIPPED: return "PPS_SKIPPED";
    TS_CTRL: return "TS_CTRL";
    TS_STATUS: return "TS_STATUS";
    TS_POP: return "TS_POP";
    TS_NS: return "TS_NS";
    TS_SEC_LO: return "TS_SEC_LO";
    TS_SEC_HI: return "TS_SEC_HI";
    TS_LOST: return "TS_LOST";
    TX_DELAY: return "TX_DELAY";
    RX_DELAY: return "RX_DELAY";
    PULSE_DELAY: return "PULSE_DELAY";
    PULSE_CORR: return "PULSE_CORR";
    SERVO_CTRL: return "SERVO_CTRL";
    SERVO_STATE: return "SERVO_STATE";
    SERVO_KP: return "SERVO_KP";
    SERVO_KI: return "SERVO_KI";
    SERVO_OUT_LIMIT: return "SERVO_OUT_LIMIT";
    SERVO_INT_LIMIT: return "SERVO_INT_LIMIT";
    SERVO_SETPOINT: return "SERVO_SETPOINT";
    SERVO_SETPOINT_SLEW: return "SERVO_SETPOINT_SLEW";
    SERVO_STEP_THRESHOLD: return "SERVO_STEP_THRESHOLD";
    SERVO_LOCK_THRESHOLD: return "SERVO_LOCK_THRESHOLD";
    SERVO_UNLOCK_THRESHOLD: return "SERVO_UNLOCK_THRESHOLD";
    SERVO_COUNTS: return "SERVO_COUNTS";
    SERVO_PRESET: return "SERVO_PRESET";
    SERVO_FW_ERROR_LO: return "SERVO_FW_ERROR_LO";
    SERVO_FW_ERROR_HI: return "SERVO_FW_ERROR_HI";
    SERVO_FW_TIMEOUT: return "SERVO_FW_TIMEOUT";
    SERVO_PULSE_TIMEOUT: return "SERVO_PULSE_TIMEOUT";
    SERVO_DMTD_TIMEOUT: return "SERVO_DMTD_TIMEOUT";
    SERVO_OUT: return "SERVO_OUT";
    SERVO_ERROR: return "SERVO_ERROR";
    SERVO_AVERAGE: return "SERVO_AVERAGE";
    SERVO_INTEG: return "SERVO_INTEG";
    SERVO_UPDATES: return "SERVO_UPDATES";
    DMTD_CTRL: return "DMTD_CTRL";
    DMTD_STATUS: return "DMTD_STATUS";
    DMTD_PHASE: return "DMTD_PHASE";
    DMTD_DELTA: return "DMTD_DELTA";
    DMTD_AVERAGE_LO: return "DMTD_AVERAGE_LO";
    DMTD_AVERAGE_HI: return "DMTD_AVERAGE_HI";
    DMTD_REF_PERIOD: return "DMTD_REF_PERIOD";
    DMTD_LOCAL_PERIOD: return "DMTD_LOCAL_PERIOD";
    DMTD_LOST_COUNT: return "DMTD_LOST_COUNT";
    default: return $sformatf("0x%03h", address);
  endcase
endfunction

// Interrupt sources
localparam int IRQ_SOURCES = 14;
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
localparam string IRQ_NAMES[IRQ_SOURCES] = '{
    "TS_READY",
    "TS_OVERFLOW",
    "SERVO_STATE",
    "LOCK_GAINED",
    "LOCK_LOST",
    "HOLD_ENTERED",
    "HOLD_LEFT",
    "REF_LOST",
    "HELPER_MISMATCH",
    "PULSE_MISSING",
    "PPS_OUT",
    "PULSE_IN",
    "SERVO_STEP",
    "SLEW_DONE"
};
