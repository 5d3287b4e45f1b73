// Murrelet-GNSS shared types and constants

package mrl_pkg;

  // Clock and sample frame
  localparam int CLOCK_HZ = 81_840_000;
  localparam int FRAME_CYCLES = 5;
  localparam int SAMPLES_PER_MS = 16_368;
  localparam int SAMPLES_PER_CHIP = 16;

  // Channel organisation
  localparam int NUM_CHANNELS = 16;
  localparam int NUM_LANES = 4;
  localparam int SLOTS_PER_LANE = 4;
  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);

  // Time base
  localparam int SAMPLE_INDEX_W = 64;
  localparam int CYCLE_W = 64;
  localparam int PPS_FRAC_W = 16;

  // Numerically controlled oscillators
  localparam int NCO_W = 32;
  localparam logic [NCO_W-1:0] CODE_STEP_NOMINAL = 32'h1000_0000;

  // Code and navigation bit structure
  localparam int CODE_LENGTH = 1023;
  localparam int CHIP_W = 10;
  localparam int MS_PER_BIT = 20;
  localparam int MS_IN_BIT_W = 5;
  localparam int BIT_COUNT_W = 32;
  localparam int CARRIER_CYCLE_W = 32;
  localparam int G2_SEED_W = 10;
  localparam int PRN_COUNT = 32;
  localparam int PRN_W = 5;

  // Sample and correlator arithmetic
  localparam int RAW_W = 2;
  localparam int BB_W = 4;
  localparam int LO_W = 3;
  localparam int LO_PHASE_W = 3;
  localparam int REPLICA_W = 8;
  localparam int REPLICA_SCALE = 64;
  localparam int REPLICA_FRAC_SHIFT = 22;
  localparam int ACC_W = 32;

  // Loop update scheduling and channel bookkeeping
  localparam int UPDATE_DELAY_SAMPLES = 1024;
  localparam int RUN_TAG_W = 12;
  localparam int NUM_PROFILES = 4;
  localparam int PROFILE_W = 2;
  localparam int DUMP_MS_W = 5;

  // Half correlator spacing in code NCO fraction units (0.25, 0.125, 0.05 chip)
  localparam logic [NCO_W-1:0] HALF_SPACING_HALF = 32'h4000_0000;
  localparam logic [NCO_W-1:0] HALF_SPACING_QUARTER = 32'h2000_0000;
  localparam logic [NCO_W-1:0] HALF_SPACING_TENTH = 32'h0CCC_CCCD;

  typedef enum logic [1:0] {
    MODE_IDLE    = 2'd0,
    MODE_ACQUIRE = 2'd1,
    MODE_TRACK   = 2'd2
  } ch_mode_e;

  typedef enum logic [1:0] {
    SPACING_HALF    = 2'd0,
    SPACING_QUARTER = 2'd1,
    SPACING_TENTH   = 2'd2
  } spacing_e;

  typedef enum logic {
    FORMAT_REAL    = 1'b0,
    FORMAT_COMPLEX = 1'b1
  } sample_format_e;

  typedef logic [SAMPLE_INDEX_W-1:0] sample_index_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [RUN_TAG_W-1:0] run_tag_t;
  typedef logic [CHANNEL_W-1:0] channel_t;

  typedef struct packed {
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
  } bb_sample_t;

  // Front end configuration
  typedef struct packed {
    sample_format_e   format;
    logic [NCO_W-1:0] if_step;
  } fe_cfg_t;

  // Channel commands from firmware or from the handover unit
  typedef enum logic [2:0] {
    CMD_NONE    = 3'd0,
    CMD_IDLE    = 3'd1,
    CMD_START   = 3'd2,
    CMD_RATES   = 3'd3,
    CMD_PROFILE = 3'd4,
    CMD_SPACING = 3'd5
  } ch_cmd_op_e;

  // The channel drops a tagged command whose tag is not its current run tag.
  typedef struct packed {
    ch_cmd_op_e              op;
    channel_t                channel;
    logic                    tag_valid;
    run_tag_t                tag;
    ch_mode_e                mode;
    logic [G2_SEED_W-1:0]    g2_seed;
    sample_index_t           start_index;
    logic [NCO_W-1:0]        code_phase;
    logic [NCO_W-1:0]        code_step;
    logic signed [NCO_W-1:0] carrier_step;
    logic [NCO_W-1:0]        carrier_phase;
    spacing_e                spacing;
    logic [PROFILE_W-1:0]    profile;
  } ch_cmd_t;

  // Scheduled updates from the loop engine and the handover unit
  typedef enum logic [1:0] {
    UPD_RATES = 2'd0,
    UPD_ALIGN = 2'd1,
    UPD_TRACK = 2'd2
  } ch_upd_kind_e;

  typedef struct packed {
    ch_upd_kind_e            kind;
    channel_t                channel;
    run_tag_t                tag;
    sample_index_t           apply_index;
    logic [NCO_W-1:0]        code_step;
    logic signed [NCO_W-1:0] carrier_step;
    logic [MS_IN_BIT_W-1:0]  ms_offset;
  } ch_upd_t;

  // Dump mailbox entry
  typedef struct packed {
    run_tag_t                tag;
    ch_mode_e                mode;
    logic [PROFILE_W-1:0]    profile;
    logic [DUMP_MS_W-1:0]    length_ms;
    spacing_e                spacing;
    logic                    bit_synced;
    logic [MS_IN_BIT_W-1:0]  ms_in_bit;
    logic [BIT_COUNT_W-1:0]  bit_count;
    sample_index_t           sample_index;
    logic signed [ACC_W-1:0] ie;
    logic signed [ACC_W-1:0] qe;
    logic signed [ACC_W-1:0] ip;
    logic signed [ACC_W-1:0] qp;
    logic signed [ACC_W-1:0] il;
    logic signed [ACC_W-1:0] ql;
  } dump_t;

  // Per-channel measurement latched at an epoch
  typedef struct packed {
    ch_mode_e                          mode;
    run_tag_t                          tag;
    logic                              bit_synced;
    logic                              code_lock;
    logic                              carrier_lock;
    logic [MS_IN_BIT_W-1:0]            ms_in_bit;
    logic [BIT_COUNT_W-1:0]            bit_count;
    logic [CHIP_W-1:0]                 chip;
    logic [NCO_W-1:0]                  code_phase;
    logic signed [CARRIER_CYCLE_W-1:0] carrier_cycles;
    logic [NCO_W-1:0]                  carrier_phase;
  } ch_meas_t;

  // Per-channel state seen by other units
  typedef struct packed {
    ch_mode_e             mode;
    run_tag_t             tag;
    logic                 bit_synced;
    logic [PROFILE_W-1:0] profile;
    spacing_e             spacing;
  } ch_status_t;

  // Half spacing offset of the early and late replicas
  function automatic logic [NCO_W-1:0] half_spacing(spacing_e spacing);
    case (spacing)
      SPACING_HALF:    return HALF_SPACING_HALF;
      SPACING_QUARTER: return HALF_SPACING_QUARTER;
      default:         return HALF_SPACING_TENTH;
    endcase
  endfunction

  // Sign-magnitude decode to +-1 or +-3
  function automatic logic signed [2:0] decode_sign_magnitude(logic [RAW_W-1:0] raw);
    logic signed [2:0] magnitude;
    magnitude = raw[0] ? 3'sd3 : 3'sd1;
    return raw[1] ? -magnitude : magnitude;
  endfunction

  // Local oscillator table, eight phases centred at (k + 0.5) * 45 degrees
  function automatic logic signed [LO_W-1:0] lo_cos(logic [LO_PHASE_W-1:0] phase);
    case (phase)
      3'd0, 3'd7: return 3'sd2;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  function automatic logic signed [LO_W-1:0] lo_sin(logic [LO_PHASE_W-1:0] phase);
    case (phase)
      3'd0, 3'd3: return 3'sd1;
      3'd1, 3'd2: return 3'sd2;
      3'd4, 3'd7: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  // G2 register at chip 0 for PRN 1 to 32. Bit k holds stage k + 1, and stage 10 is the output.
  // The first ten chips of each code match the octal column of the interface specification.
  function automatic logic [G2_SEED_W-1:0] g2_seed(logic [PRN_W-1:0] prn_index);
    case (prn_index)
      5'd0: return 10'h0DF;
      5'd1: return 10'h06F;
      5'd2: return 10'h037;
      5'd3: return 10'h01B;
      5'd4: return 10'h1A4;
      5'd5: return 10'h0D2;
      5'd6: return 10'h1A6;
      5'd7: return 10'h0D3;
      5'd8: return 10'h069;
      5'd9: return 10'h0BB;
      5'd10: return 10'h05D;
      5'd11: return 10'h017;
      5'd12: return 10'h00B;
      5'd13: return 10'h005;
      5'd14: return 10'h002;
      5'd15: return 10'h001;
      5'd16: return 10'h191;
      5'd17: return 10'h0C8;
      5'd18: return 10'h064;
      5'd19: return 10'h032;
      5'd20: return 10'h019;
      5'd21: return 10'h00C;
      5'd22: return 10'h1CC;
      5'd23: return 10'h039;
      5'd24: return 10'h01C;
      5'd25: return 10'h00E;
      5'd26: return 10'h007;
      5'd27: return 10'h003;
      5'd28: return 10'h1A8;
      5'd29: return 10'h0D4;
      5'd30: return 10'h06A;
      default: return 10'h035;
    endcase
  endfunction

  // One chip step of the G1 and seeded G2 registers
  function automatic logic [9:0] g1_next(logic [9:0] state);
    return {state[8:0], state[2] ^ state[9]};
  endfunction

  function automatic logic [9:0] g2_next(logic [9:0] state);
    return {state[8:0], state[1] ^ state[2] ^ state[5] ^ state[7] ^ state[8] ^ state[9]};
  endfunction

endpackage
