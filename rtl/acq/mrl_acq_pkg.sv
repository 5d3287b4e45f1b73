// Acquisition types and constants

package mrl_acq_pkg;

  import mrl_pkg::*;

  // Transform and snapshot geometry
  localparam int ACQ_LOG2_POINTS = 11;
  localparam int ACQ_POINTS = 2048;
  localparam int ACQ_INDEX_W = ACQ_LOG2_POINTS;
  localparam int SNAP_WORD_SAMPLES = 8;
  localparam int SNAP_WORDS = 2560;
  localparam int SNAP_ADDR_W = 12;

  // Doppler grid
  localparam int BIN_HALF_MAX = 40;
  localparam int BIN_HALF_W = 6;
  localparam int BIN_W = 7;
  localparam int FREQ_W = NCO_W;

  // Detection arithmetic
  localparam int POWER_W = 32;
  localparam int EXPONENT_W = 5;
  localparam int RATIO_W = 8;
  localparam int RATIO_FRAC_W = 5;
  localparam int GUARD_W = 4;
  localparam int MARGIN_W = 8;
  localparam int NONCOH_W = 6;

  // Bin step in carrier NCO units, the unit of the channel carrier step (16.368 Msps, 32 bits)
  localparam logic [FREQ_W-1:0] STEP_250_HZ = 32'd65_599;
  localparam logic [FREQ_W-1:0] STEP_500_HZ = 32'd131_197;
  localparam logic [FREQ_W-1:0] STEP_1000_HZ = 32'd262_395;

  // Phase 2 offset of 0.2 step, rounded, in the same unit
  localparam logic [FREQ_W-1:0] REFINE_250_HZ = 32'd13_120;
  localparam logic [FREQ_W-1:0] REFINE_500_HZ = 32'd26_239;
  localparam logic [FREQ_W-1:0] REFINE_1000_HZ = 32'd52_479;

  // Datapath scaling
  localparam int DATA_W = 16;
  localparam int FOLD_W = 13;
  localparam int CODE_AMPLITUDE = 16383;
  localparam int SHIFT_W = 4;
  localparam int PRODUCT_SHIFT = 3;
  localparam int POWER_SHIFT = 4;
  localparam int PHASE_W = 39;
  localparam int CELL_W = 10;

  // Coherent integration time
  typedef enum logic [1:0] {
    COHERENT_1MS  = 2'd0,
    COHERENT_2MS  = 2'd1,
    COHERENT_5MS  = 2'd2,
    COHERENT_10MS = 2'd3
  } coherent_e;

  // Doppler bin step
  typedef enum logic [1:0] {
    DOPPLER_STEP_250  = 2'd0,
    DOPPLER_STEP_500  = 2'd1,
    DOPPLER_STEP_1000 = 2'd2
  } doppler_step_e;

  // Search phase reported in the status
  typedef enum logic [2:0] {
    ACQ_PHASE_IDLE    = 3'd0,
    ACQ_PHASE_CAPTURE = 3'd1,
    ACQ_PHASE_SEARCH  = 3'd2,
    ACQ_PHASE_REFINE  = 3'd3,
    ACQ_PHASE_XCORR   = 3'd4,
    ACQ_PHASE_REMEASURE = 3'd5
  } acq_phase_e;

  // Transform tag, carried beside the data from the feeder to the decisions
  typedef struct packed {
    logic                     code;
    logic                     refine;
    logic                     remeasure;
    logic                     replica;
    logic                     scale;
    logic [PRN_W-1:0]         partner;
    logic [PRN_W-1:0]         prn;
    logic [BIN_W-1:0]         bin;
    logic signed [FREQ_W-1:0] frequency;
    logic [NONCOH_W-1:0]      block;
    logic [SHIFT_W-1:0]       shift;
    logic [ACQ_INDEX_W-1:0]   offset;
    logic [ACQ_INDEX_W-1:0]   seek;
    logic [ACQ_INDEX_W-1:0]   probe;
    logic                     first_block;
    logic                     last_block;
    logic                     first_cell;
    logic                     last_cell;
  } acq_tag_t;

  // Candidate cells of the cross-correlation check, kept per PRN in phase 1
  localparam int CANDIDATES = 4;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);
  localparam int CANDIDATE_WORDS = 4;
  localparam int CANDIDATE_ADDR_W = PRN_W + CANDIDATE_W + $clog2(CANDIDATE_WORDS);

  // Peak, exponent and ratio flag sit in word 0, so the guard scan reads one word per candidate
  typedef struct packed {
    logic [POWER_W-1:0]       peak_before;
    logic [POWER_W-1:0]       peak_after;
    logic [POWER_W-1:0]       second;
    logic signed [FREQ_W-1:0] frequency;
    logic [POWER_W-1:0]       floor_level;
    logic [POWER_W-1:0]       peak;
    logic [ACQ_INDEX_W-1:0]   index;
    logic [BIN_W-1:0]         bin;
    logic [EXPONENT_W-1:0]    exponent;
    logic                     passed;
  } acq_candidate_t;

  // Spacing of the code cross-correlation lines (1 kHz) and its reciprocal in 2^-32 steps
  localparam logic [FREQ_W-1:0] LINE_STEP = 32'd262_395;
  localparam int LINE_RECIPROCAL = 16_368;

  // Sub-bins inside a bin step, at most 1/(2T) apart
  localparam int SUBBIN_W = 5;

  typedef struct packed {
    logic [SUBBIN_W-1:0] count;
    logic [FREQ_W-1:0]   spacing;
    logic [FREQ_W-1:0]   offset;
    logic [FREQ_W-1:0]   refine;
  } subbin_plan_t;

  // Search configuration, taken at the start
  typedef struct packed {
    logic [PRN_COUNT-1:0]     prn_mask;
    coherent_e                coherent;
    logic [NONCOH_W-1:0]      noncoherent_minus_one;
    logic signed [FREQ_W-1:0] doppler_center;
    logic [BIN_HALF_W-1:0]    bin_half_count;
    doppler_step_e            doppler_step;
    logic [RATIO_W-1:0]       detect_ratio;
    logic [GUARD_W-1:0]       guard_steps;
    logic [MARGIN_W-1:0]      xcorr_margin;
    logic                     refine_enable;
    logic                     xcorr_enable;
  } acq_cfg_t;

  // Search progress
  typedef struct packed {
    logic             busy;
    logic             aborted;
    logic             capture_error;
    logic             saturated;
    acq_phase_e       phase;
    logic [PRN_W-1:0] prn;
    logic [BIN_W-1:0] bin;
    logic [PRN_W:0]   detected_count;
  } acq_status_t;

  // One result table entry, indexed by PRN number minus one
  typedef struct packed {
    logic                     valid;
    logic                     detected;
    logic                     refined;
    logic                     xcorr;
    logic [ACQ_INDEX_W-1:0]   code_phase;
    logic signed [FREQ_W-1:0] frequency;
    logic [BIN_W-1:0]         bin;
    logic [POWER_W-1:0]       peak;
    logic [POWER_W-1:0]       second_peak;
    logic [POWER_W-1:0]       peak_before;
    logic [POWER_W-1:0]       peak_after;
    logic [EXPONENT_W-1:0]    exponent;
    sample_index_t            snap_start_index;
  } acq_result_t;

  // Number of ms folded into one block
  function automatic logic [3:0] coherent_ms(coherent_e coherent);
    case (coherent)
      COHERENT_1MS: return 4'd1;
      COHERENT_2MS: return 4'd2;
      COHERENT_5MS: return 4'd5;
      default:      return 4'd10;
    endcase
  endfunction

  // Fixed left shift of the folded block ahead of the forward transform
  function automatic logic [2:0] fold_gain(coherent_e coherent);
    case (coherent)
      COHERENT_1MS: return 3'd5;
      COHERENT_2MS: return 3'd4;
      COHERENT_5MS: return 3'd3;
      default:      return 3'd2;
    endcase
  endfunction

  function automatic logic [FREQ_W-1:0] doppler_step_size(doppler_step_e step);
    case (step)
      DOPPLER_STEP_250: return STEP_250_HZ;
      DOPPLER_STEP_500: return STEP_500_HZ;
      default:          return STEP_1000_HZ;
    endcase
  endfunction

  function automatic logic [FREQ_W-1:0] refine_offset(doppler_step_e step);
    case (step)
      DOPPLER_STEP_250: return REFINE_250_HZ;
      DOPPLER_STEP_500: return REFINE_500_HZ;
      default:          return REFINE_1000_HZ;
    endcase
  endfunction

  // Sub-bin count, spacing, offset of the first sub-bin below the bin and phase 2 offset
  function automatic subbin_plan_t subbin_plan(coherent_e coherent, doppler_step_e step);
    logic [3:0] index;
    index = {coherent, step == DOPPLER_STEP_250 ? 2'd0 : step == DOPPLER_STEP_500 ? 2'd1 : 2'd2};
    case (index)
      4'h2:    return '{5'd2, 32'd131_198, 32'd65_599, 32'd26_240};
      4'h5:    return '{5'd2, 32'd65_599, 32'd32_799, 32'd13_120};
      4'h6:    return '{5'd4, 32'd65_599, 32'd98_398, 32'd13_120};
      4'h8:    return '{5'd3, 32'd21_866, 32'd21_866, 32'd4_373};
      4'h9:    return '{5'd5, 32'd26_239, 32'd52_478, 32'd5_248};
      4'hA:    return '{5'd10, 32'd26_240, 32'd118_080, 32'd5_248};
      4'hC:    return '{5'd5, 32'd13_120, 32'd26_240, 32'd2_624};
      4'hD:    return '{5'd10, 32'd13_120, 32'd59_040, 32'd2_624};
      4'hE:    return '{5'd20, 32'd13_120, 32'd124_640, 32'd2_624};
      default: return '{5'd1, doppler_step_size(step), 32'd0, refine_offset(step)};
    endcase
  endfunction

  // Snapshot sample j of a word, in-phase part in the upper nibble
  function automatic logic signed [BB_W-1:0] snap_i(logic [63:0] word, logic [2:0] j);
    return word[8*j+4+:4];
  endfunction

  function automatic logic signed [BB_W-1:0] snap_q(logic [63:0] word, logic [2:0] j);
    return word[8*j+:4];
  endfunction

  // Wipe table, sixteen phases centered at (k + 0.5) * 22.5 degrees, amplitude 31
  localparam int WIPE_W = 6;

  function automatic logic signed [WIPE_W-1:0] wipe_cos(logic [3:0] phase);
    case (phase)
      4'd0, 4'd15: return 6'sd30;
      4'd1, 4'd14: return 6'sd26;
      4'd2, 4'd13: return 6'sd17;
      4'd3, 4'd12: return 6'sd6;
      4'd4, 4'd11: return -6'sd6;
      4'd5, 4'd10: return -6'sd17;
      4'd6, 4'd9:  return -6'sd26;
      default:     return -6'sd30;
    endcase
  endfunction

  function automatic logic signed [WIPE_W-1:0] wipe_sin(logic [3:0] phase);
    return wipe_cos(phase - 4'd4);
  endfunction

endpackage
