// Handover types and constants

package mrl_ffe_pkg;

  import mrl_pkg::*;

  // Sums per handover
  localparam int PROMPT_SUMS = 5;
  localparam int SUM_COUNT_W = 3;

  // Settings widths
  localparam int LEAD_W = 16;
  localparam int POWER_THRESHOLD_W = 32;
  localparam int THRESHOLD_SHIFT = 16;

  // Power threshold after reset, a quarter of the mean prompt power expected at 42 dB-Hz
  localparam logic [POWER_THRESHOLD_W-1:0] POWER_THRESHOLD_RESET = 32'h0005_0000;

  // Fractional code phase of the acquisition peak, 1/256 of a 2.048 Msps sample
  localparam int PEAK_FRAC_W = 8;
  localparam int MAGNITUDE_W = 16;
  localparam int QUOTIENT_W = PEAK_FRAC_W + 3;

  // Epoch offset from the snapshot start, 2^-15 input sample
  localparam int OFFSET_FRAC_W = 15;
  localparam int OFFSET_W = 31;

  // Code period, 2^-32 input sample
  localparam int PERIOD_FRAC_W = 32;
  localparam int PERIOD_W = 47;
  localparam int EPOCH_W = 66;

  // Snapshot age limit, in input samples
  localparam int AGE_W = 26;
  localparam int PERIODS_W = 19;

  // Reciprocal of 16,368 as (2^12 + 2^2) / 2^26
  localparam int PERIOD_RECIPROCAL_SHIFT = 26;

  // Carrier aiding, 1/1540 as 43,577 / 2^26
  localparam int AID_MULT = 43_577;
  localparam int AID_SHIFT = 26;

  // Phase difference to carrier NCO units, 2^36 / 163,680 as 419,840 / 2^24
  localparam int ANGLE_W = 20;
  localparam int WEIGHTED_W = 25;
  localparam int FREQ_SCALE = 419_840;
  localparam int FREQ_SCALE_SHIFT = 24;

  // Prompt magnitude, power of one sum and of five
  localparam int PROMPT_W = 25;
  localparam int PROMPT_POWER_W = 2 * PROMPT_W + 1;
  localparam int POWER_SUM_W = PROMPT_POWER_W + 3;

  // CORDIC sizing, as in the loop engine
  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_W = 36;
  localparam int CORDIC_ANGLE_W = 24;

  // Handover state of a channel
  typedef enum logic [1:0] {
    FFE_IDLE     = 2'd0,
    FFE_STARTING = 2'd1,
    FFE_ACQUIRE  = 2'd2
  } ffe_state_e;

  // Outcome of the last handover of a channel
  typedef enum logic [2:0] {
    OUTCOME_NONE      = 3'd0,
    OUTCOME_DONE      = 3'd1,
    OUTCOME_WEAK      = 3'd2,
    OUTCOME_LATE      = 3'd3,
    OUTCOME_CANCELLED = 3'd4
  } ffe_outcome_e;

  // Reason a request is refused
  typedef enum logic [2:0] {
    REFUSE_NONE         = 3'd0,
    REFUSE_START_BUSY   = 3'd1,
    REFUSE_CHANNEL_BUSY = 3'd2,
    REFUSE_NOT_DETECTED = 3'd3,
    REFUSE_XCORR        = 3'd4,
    REFUSE_UNREFINED    = 3'd5,
    REFUSE_STALE        = 3'd6
  } ffe_refusal_e;

  // Handover state and run of a channel
  typedef struct packed {
    ffe_state_e state;
    run_tag_t   tag;
  } ffe_context_t;

  // Working sums of a channel between its start and its switch to track
  typedef struct packed {
    logic signed [NCO_W-1:0]             carrier_step;
    logic [SUM_COUNT_W-1:0]              count;
    logic [ANGLE_W-1:0]                  last_angle;
    logic [PROMPT_SUMS-3:0][ANGLE_W-1:0] difference;
    logic [POWER_SUM_W-1:0]              power_sum;
  } ffe_sums_t;

  // Sums RAM, three words a channel (carrier step with count and last angle, differences, power)
  localparam int SUMS_WORDS = 3;
  localparam int SUMS_WORD_INDEX_W = 2;
  localparam int SUMS_WORD_W = 64;
  localparam int SUMS_DEPTH = NUM_CHANNELS << SUMS_WORD_INDEX_W;

  // Accepted request, as handed to the start engine
  typedef struct packed {
    channel_t                            channel;
    logic [PRN_W-1:0]                    prn;
    spacing_e                            spacing;
    logic [PROFILE_W-1:0]                profile;
    logic [mrl_acq_pkg::ACQ_INDEX_W-1:0] code_phase;
    logic signed [NCO_W-1:0]             frequency;
    logic [31:0]                         peak;
    logic [31:0]                         peak_before;
    logic [31:0]                         peak_after;
    sample_index_t                       snap_start_index;
    sample_index_t                       earliest_start;
  } ffe_request_t;

  // Settings from the register map
  typedef struct packed {
    logic [PRN_W-1:0]             prn;
    channel_t                     channel;
    spacing_e                     spacing;
    logic [PROFILE_W-1:0]         profile;
    logic [LEAD_W-1:0]            min_lead;
    logic [POWER_THRESHOLD_W-1:0] power_threshold;
  } ffe_cfg_t;

  // Unit status
  typedef struct packed {
    logic         start_busy;
    ffe_refusal_e refusal;
  } ffe_status_t;

  // Per-channel status
  typedef struct packed {
    ffe_state_e       state;
    ffe_outcome_e     outcome;
    logic [PRN_W-1:0] prn;
  } ffe_ch_status_t;

endpackage
