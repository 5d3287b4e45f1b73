// Time unit registers and widths

package mrl_time_pkg;

  import mrl_pkg::*;

  localparam int TARGET_W = CYCLE_W + PPS_FRAC_W;
  localparam int SPAN_W = 48;
  localparam int DELTA_W = SPAN_W + 2;
  localparam int MARGIN_W = TARGET_W + 2;
  localparam int EPOCH_MIN_SPACING = 32;

  // Register offsets
  localparam logic [11:0] ADDR_CYCLE_LO = 12'h100;
  localparam logic [11:0] ADDR_CYCLE_HI = 12'h104;
  localparam logic [11:0] ADDR_SAMPLE_LO = 12'h108;
  localparam logic [11:0] ADDR_SAMPLE_HI = 12'h10C;
  localparam logic [11:0] ADDR_EPOCH_CONTROL = 12'h110;
  localparam logic [11:0] ADDR_EPOCH_PERIOD = 12'h114;
  localparam logic [11:0] ADDR_EPOCH_FIRST_LO = 12'h118;
  localparam logic [11:0] ADDR_EPOCH_FIRST_HI = 12'h11C;
  localparam logic [11:0] ADDR_EPOCH_ONESHOT_LO = 12'h120;
  localparam logic [11:0] ADDR_EPOCH_ONESHOT_HI = 12'h124;
  localparam logic [11:0] ADDR_EPOCH_SEQUENCE = 12'h128;
  localparam logic [11:0] ADDR_EPOCH_DROPPED = 12'h12C;
  localparam logic [11:0] ADDR_EPOCH_NEXT_LO = 12'h130;
  localparam logic [11:0] ADDR_EPOCH_NEXT_HI = 12'h134;
  localparam logic [11:0] ADDR_PPS_CONTROL = 12'h140;
  localparam logic [11:0] ADDR_PPS_STATUS = 12'h144;
  localparam logic [11:0] ADDR_PPS_WIDTH = 12'h148;
  localparam logic [11:0] ADDR_PPS_GUARD = 12'h14C;
  localparam logic [11:0] ADDR_PPS_START_LO = 12'h150;
  localparam logic [11:0] ADDR_PPS_START_HI = 12'h154;
  localparam logic [11:0] ADDR_PPS_PERIOD_LO = 12'h158;
  localparam logic [11:0] ADDR_PPS_PERIOD_HI = 12'h15C;
  localparam logic [11:0] ADDR_PPS_OFFSET_LO = 12'h160;
  localparam logic [11:0] ADDR_PPS_OFFSET_HI = 12'h164;
  localparam logic [11:0] ADDR_PPS_NEXT_FRAC = 12'h168;
  localparam logic [11:0] ADDR_PPS_NEXT_LO = 12'h16C;
  localparam logic [11:0] ADDR_PPS_NEXT_HI = 12'h170;
  localparam logic [11:0] ADDR_PPS_EDGE_LO = 12'h174;
  localparam logic [11:0] ADDR_PPS_EDGE_HI = 12'h178;
  localparam logic [11:0] ADDR_PPS_RESIDUAL = 12'h17C;

endpackage
