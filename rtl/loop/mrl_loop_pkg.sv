// Tracking loop types and constants

package mrl_loop_pkg;

  import mrl_pkg::*;

  // Coefficient and error formats
  localparam int COEF_MANT_W = 16;
  localparam int COEF_SHIFT_W = 5;
  localparam int ORDER_W = 2;
  localparam int INTEG_W = 64;

  // CORDIC and divider
  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_W = 36;
  localparam int ANGLE_W = 24;
  localparam int DIV_W = 36;
  localparam int QUOTIENT_W = 17;
  localparam int QUOTIENT_FRAC_W = 15;

  // Lock detectors
  localparam int WINDOW_W = 8;
  localparam int THRESHOLD_W = 16;
  localparam int LOCK_SUM_W = 25;

  // Bit sync and data bits
  localparam int BIN_COUNT_W = 8;
  localparam int BIT_FIFO_DEPTH = 32;
  localparam int BIT_FIFO_LEVEL_W = 8;

  // Carrier aiding, code step = carrier step * AID_MULT / 2^AID_SHIFT (1/1540)
  localparam int AID_MULT = 43_577;
  localparam int AID_SHIFT = 26;

  // Early-minus-late gain per spacing, Q15 of (2 - d) / 2
  localparam int DLL_SCALE_HALF = 24_576;
  localparam int DLL_SCALE_QUARTER = 28_672;
  localparam int DLL_SCALE_TENTH = 31_130;

  // Gain as mant * 2^-shift
  typedef struct packed {
    logic [COEF_SHIFT_W-1:0] shift;
    logic [COEF_MANT_W-1:0]  mant;
  } loop_coef_t;

  // One loop profile
  typedef struct packed {
    logic [ORDER_W-1:0]   pll_order;
    logic [ORDER_W-1:0]   fll_order;
    logic [ORDER_W-1:0]   dll_order;
    logic [DUMP_MS_W-1:0] dump_ms;
    loop_coef_t           pll_c0;
    loop_coef_t           pll_c1;
    loop_coef_t           pll_c2;
    loop_coef_t           fll_c1;
    loop_coef_t           fll_c2;
    loop_coef_t           dll_c0;
    loop_coef_t           dll_c1;
  } loop_profile_t;

  // Committed loop settings
  typedef struct packed {
    loop_profile_t [NUM_PROFILES-1:0] profile;
    logic [WINDOW_W-1:0]              lock_window;
    logic signed [THRESHOLD_W-1:0]    lock_threshold;
    logic signed [THRESHOLD_W-1:0]    lock_lose;
    logic [WINDOW_W-1:0]              cn0_window;
    logic [THRESHOLD_W-1:0]           cn0_threshold;
    logic [THRESHOLD_W-1:0]           cn0_lose;
    logic [BIN_COUNT_W-1:0]           bitsync_threshold;
    logic [BIN_COUNT_W-1:0]           bitsync_margin;
    logic [BIT_FIFO_LEVEL_W-1:0]      bit_fifo_level;
  } loop_cfg_t;

  // Starting rates of a run
  typedef struct packed {
    channel_t                channel;
    run_tag_t                tag;
    logic signed [NCO_W-1:0] carrier_step;
    logic [NCO_W-1:0]        code_step;
  } loop_init_t;

  // Status registers of a channel, in register order
  typedef enum logic [2:0] {
    STAT_FLAGS        = 3'd0,
    STAT_LOCK_SUM     = 3'd1,
    STAT_CN0_SUM      = 3'd2,
    STAT_PROMPT_I     = 3'd3,
    STAT_PROMPT_Q     = 3'd4,
    STAT_CARRIER_STEP = 3'd5,
    STAT_CODE_STEP    = 3'd6,
    STAT_RESERVED     = 3'd7
  } loop_stat_item_e;

  // Status read request
  typedef struct packed {
    logic            valid;
    channel_t        channel;
    loop_stat_item_e item;
  } loop_stat_req_t;

  // Data-bit FIFO entry
  typedef struct packed {
    channel_t      channel;
    logic          sign;
    sample_index_t end_index;
  } data_bit_t;

  // Loop state of one channel
  typedef struct packed {
    logic                                   started;
    logic [PROFILE_W-1:0]                   last_profile;
    logic [DUMP_MS_W-1:0]                   last_length;
    logic                                   prev_valid;
    logic signed [ACC_W-1:0]                prev_i;
    logic signed [ACC_W-1:0]                prev_q;
    logic signed [INTEG_W-1:0]              w1;
    logic signed [INTEG_W-1:0]              w2;
    logic signed [INTEG_W-1:0]              v;
    logic [WINDOW_W-1:0]                    lock_count;
    logic signed [LOCK_SUM_W-1:0]           lock_acc;
    logic [WINDOW_W-1:0]                    cn0_count;
    logic [LOCK_SUM_W-1:0]                  cn0_acc;
    logic                                   carrier_lock;
    logic                                   code_lock;
    logic [MS_PER_BIT-1:0][BIN_COUNT_W-1:0] hist;
    logic [MS_IN_BIT_W-1:0]                 lead_bin;
    logic [BIN_COUNT_W-1:0]                 lead_count;
    logic [BIN_COUNT_W-1:0]                 second_count;
    logic                                   align_sent;
    logic                                   bit_open;
    logic signed [ACC_W-1:0]                bit_acc;
    logic [DUMP_MS_W-1:0]                   bit_ms;
    logic signed [LOCK_SUM_W-1:0]           lock_sum;
    logic [LOCK_SUM_W-1:0]                  cn0_sum;
    logic signed [NCO_W-1:0]                carrier_step;
    logic [NCO_W-1:0]                       code_step;
  } loop_ch_state_t;

  // Channel state RAM, one block of 16 words per channel
  localparam int STATE_WORD_W = 48;
  localparam int STATE_WORDS = 14;
  localparam int STATE_WORD_INDEX_W = 4;
  localparam int STATE_RAM_DEPTH = NUM_CHANNELS << STATE_WORD_INDEX_W;
  localparam int STATE_RAM_ADDR_W = CHANNEL_W + STATE_WORD_INDEX_W;

  typedef logic [STATE_WORD_W-1:0] state_word_t;
  typedef state_word_t [STATE_WORDS-1:0] state_image_t;
  typedef logic [STATE_WORD_INDEX_W-1:0] state_word_index_t;

  // Fields that only the engine reads
  typedef struct packed {
    logic [PROFILE_W-1:0]                   last_profile;
    logic [DUMP_MS_W-1:0]                   last_length;
    logic                                   prev_valid;
    logic signed [INTEG_W-1:0]              w1;
    logic signed [INTEG_W-1:0]              w2;
    logic signed [INTEG_W-1:0]              v;
    logic [WINDOW_W-1:0]                    lock_count;
    logic signed [LOCK_SUM_W-1:0]           lock_acc;
    logic [WINDOW_W-1:0]                    cn0_count;
    logic [LOCK_SUM_W-1:0]                  cn0_acc;
    logic [MS_PER_BIT-1:0][BIN_COUNT_W-1:0] hist;
    logic [BIN_COUNT_W-1:0]                 lead_count;
    logic [BIN_COUNT_W-1:0]                 second_count;
    logic                                   bit_open;
    logic signed [ACC_W-1:0]                bit_acc;
    logic [DUMP_MS_W-1:0]                   bit_ms;
  } loop_ch_private_t;

  // Word k below 7 carries the field of status item k in its low bits, so a status read takes
  // one word. The private fields fill the bits above and the words from 7 on.
  localparam int REST_W = STATE_WORDS * STATE_WORD_W - 1 - MS_IN_BIT_W - 2 * LOCK_SUM_W - 2 * ACC_W
      - 2 * NCO_W;
  localparam int REST_SUM_W = STATE_WORD_W - LOCK_SUM_W;
  localparam int REST_WORD_W = STATE_WORD_W - ACC_W;
  localparam int REST_1 = STATE_WORD_W - 1 - MS_IN_BIT_W;
  localparam int REST_2 = REST_1 + REST_SUM_W;
  localparam int REST_3 = REST_2 + REST_SUM_W;
  localparam int REST_4 = REST_3 + REST_WORD_W;
  localparam int REST_5 = REST_4 + REST_WORD_W;
  localparam int REST_6 = REST_5 + REST_WORD_W;
  localparam int REST_7 = REST_6 + REST_WORD_W;

  // The run and lock flags are not stored, and the top bits of the last word are spare
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic state_image_t pack_state(loop_ch_state_t state);
    loop_ch_private_t private_fields;
    logic [REST_W-1:0] rest;
    state_image_t image;

    private_fields.last_profile = state.last_profile;
    private_fields.last_length = state.last_length;
    private_fields.prev_valid = state.prev_valid;
    private_fields.w1 = state.w1;
    private_fields.w2 = state.w2;
    private_fields.v = state.v;
    private_fields.lock_count = state.lock_count;
    private_fields.lock_acc = state.lock_acc;
    private_fields.cn0_count = state.cn0_count;
    private_fields.cn0_acc = state.cn0_acc;
    private_fields.hist = state.hist;
    private_fields.lead_count = state.lead_count;
    private_fields.second_count = state.second_count;
    private_fields.bit_open = state.bit_open;
    private_fields.bit_acc = state.bit_acc;
    private_fields.bit_ms = state.bit_ms;
    rest = REST_W'(private_fields);

    image[STAT_FLAGS] = {rest[REST_1-1:0], state.lead_bin, state.align_sent};
    image[STAT_LOCK_SUM] = {rest[REST_2-1:REST_1], state.lock_sum};
    image[STAT_CN0_SUM] = {rest[REST_3-1:REST_2], state.cn0_sum};
    image[STAT_PROMPT_I] = {rest[REST_4-1:REST_3], state.prev_i};
    image[STAT_PROMPT_Q] = {rest[REST_5-1:REST_4], state.prev_q};
    image[STAT_CARRIER_STEP] = {rest[REST_6-1:REST_5], state.carrier_step};
    image[STAT_CODE_STEP] = {rest[REST_7-1:REST_6], state.code_step};
    for (int k = 7; k < STATE_WORDS; k++) begin
      image[k] = rest[REST_7+(k-7)*STATE_WORD_W+:STATE_WORD_W];
    end
    return image;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The run flag and the lock flags are kept in flops and come from base
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_ch_state_t unpack_state(state_image_t image, loop_ch_state_t base);
    loop_ch_private_t private_fields;
    logic [REST_W-1:0] rest;
    loop_ch_state_t state;

    rest[REST_1-1:0] = image[STAT_FLAGS][STATE_WORD_W-1:1+MS_IN_BIT_W];
    rest[REST_2-1:REST_1] = image[STAT_LOCK_SUM][STATE_WORD_W-1:LOCK_SUM_W];
    rest[REST_3-1:REST_2] = image[STAT_CN0_SUM][STATE_WORD_W-1:LOCK_SUM_W];
    rest[REST_4-1:REST_3] = image[STAT_PROMPT_I][STATE_WORD_W-1:ACC_W];
    rest[REST_5-1:REST_4] = image[STAT_PROMPT_Q][STATE_WORD_W-1:ACC_W];
    rest[REST_6-1:REST_5] = image[STAT_CARRIER_STEP][STATE_WORD_W-1:NCO_W];
    rest[REST_7-1:REST_6] = image[STAT_CODE_STEP][STATE_WORD_W-1:NCO_W];
    for (int k = 7; k < STATE_WORDS; k++) begin
      rest[REST_7+(k-7)*STATE_WORD_W+:STATE_WORD_W] = image[k];
    end
    private_fields = loop_ch_private_t'(rest[$bits(loop_ch_private_t)-1:0]);

    state = base;
    state.align_sent = image[STAT_FLAGS][0];
    state.lead_bin = image[STAT_FLAGS][MS_IN_BIT_W:1];
    state.lock_sum = image[STAT_LOCK_SUM][LOCK_SUM_W-1:0];
    state.cn0_sum = image[STAT_CN0_SUM][LOCK_SUM_W-1:0];
    state.prev_i = image[STAT_PROMPT_I][ACC_W-1:0];
    state.prev_q = image[STAT_PROMPT_Q][ACC_W-1:0];
    state.carrier_step = image[STAT_CARRIER_STEP][NCO_W-1:0];
    state.code_step = image[STAT_CODE_STEP][NCO_W-1:0];
    state.last_profile = private_fields.last_profile;
    state.last_length = private_fields.last_length;
    state.prev_valid = private_fields.prev_valid;
    state.w1 = private_fields.w1;
    state.w2 = private_fields.w2;
    state.v = private_fields.v;
    state.lock_count = private_fields.lock_count;
    state.lock_acc = private_fields.lock_acc;
    state.cn0_count = private_fields.cn0_count;
    state.cn0_acc = private_fields.cn0_acc;
    state.hist = private_fields.hist;
    state.lead_count = private_fields.lead_count;
    state.second_count = private_fields.second_count;
    state.bit_open = private_fields.bit_open;
    state.bit_acc = private_fields.bit_acc;
    state.bit_ms = private_fields.bit_ms;
    return state;
  endfunction

  // Register value of a status item from its state word
  function automatic logic [31:0] status_value(loop_stat_item_e item, state_word_t word,
                                               logic carrier_lock, logic code_lock);
    case (item)
      STAT_FLAGS: return {19'h0, word[MS_IN_BIT_W:1], 5'h0, word[0], code_lock, carrier_lock};
      STAT_LOCK_SUM: return 32'($signed(word[LOCK_SUM_W-1:0]));
      STAT_CN0_SUM: return 32'(word[LOCK_SUM_W-1:0]);
      STAT_PROMPT_I, STAT_PROMPT_Q, STAT_CARRIER_STEP, STAT_CODE_STEP: return word[31:0];
      default: return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared multiplier of the loop engine
  localparam int LOOP_MUL_W = 18;
  localparam int LOOP_PRODUCT_W = 2 * LOOP_MUL_W;
  localparam int LOOP_TAG_W = 4;

  // Destinations of the multiplier results, and the tag of a product the filter takes
  typedef enum logic [LOOP_TAG_W-1:0] {
    P_I2_SQ    = 4'd0,
    P_Q2_SQ    = 4'd1,
    P_LOCK_NUM = 4'd2,
    P_CROSS_A  = 4'd3,
    P_CROSS_B  = 4'd4,
    P_DOT_A    = 4'd5,
    P_DOT_B    = 4'd6,
    P_I1_SQ    = 4'd7,
    P_Q1_SQ    = 4'd8,
    P_NB_I     = 4'd9,
    P_NB_Q     = 4'd10,
    P_EC       = 4'd11,
    P_EF       = 4'd12,
    P_LOCK_THR = 4'd13,
    P_CN0_THR  = 4'd14,
    P_STREAM   = 4'd15
  } loop_product_e;

  // Products of the filter and starting-rate programs
  typedef enum logic [3:0] {
    M_KP0,
    M_KP1,
    M_KP2,
    M_KF1,
    M_KF2,
    M_KD0,
    M_KD1,
    M_AID_HIGH,
    M_AID_LOW,
    M_INIT_HIGH,
    M_INIT_LOW
  } loop_stream_e;

  // Operands of the filter accumulator
  typedef enum logic [2:0] {
    A_ZERO,
    A_ACC,
    A_DOUBLE,
    A_Y,
    A_AID,
    A_INVERT
  } filter_a_e;

  typedef enum logic [2:0] {
    B_TERM,
    B_Y_BIT,
    B_W1,
    B_W2,
    B_V,
    B_NOMINAL,
    B_NOMINAL_LESS,
    B_INIT_CODE
  } filter_b_e;

  localparam int FILTER_TICK_W = 6;

  // Engine steps
  typedef enum logic [5:0] {
    S_IDLE,
    S_LOAD,
    S_INIT,
    S_RESTART,
    S_SHIFT,
    S_NORMALIZE,
    S_POWER_ISSUE,
    S_POWER_DRAIN,
    S_POWER_SUMS,
    S_DIV_LOCK,
    S_DIV_FLL,
    S_DIV_CN0,
    S_CORDIC_WAIT,
    S_DIV_DLL,
    S_ERROR_ISSUE,
    S_ERROR_DRAIN,
    S_ERRORS,
    S_FILTER,
    S_LOCK,
    S_DONE,
    S_DECIDE,
    S_STORE
  } loop_step_e;

endpackage
