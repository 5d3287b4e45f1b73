// Loop engine sequencer

module mrl_loop_engine
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_loop_math_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  dump_t                         i_dump,
    input  loop_ch_state_t                i_state,
    input  logic                          i_commit,
    input  loop_profile_t                 i_profile,
    input  logic                          i_init_use,
    input  logic signed       [NCO_W-1:0] i_init_carrier,
    input  logic              [NCO_W-1:0] i_init_code,
    /* verilator lint_off UNUSEDSIGNAL */
    input  loop_cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_busy,
    output logic                          o_done,
    output loop_ch_state_t                o_state,
    output logic                          o_align,
    output logic                          o_push,
    output logic                          o_push_sign,
    output logic                          o_lock_lost,
    output logic                          o_storing,
    output logic                          o_ram_req,
    output logic                          o_ram_write,
    output state_word_index_t             o_ram_word,
    output state_word_t                   o_ram_wdata,
    input  logic                          i_ram_grant,
    input  state_word_t                   i_ram_rdata
);

  loop_step_e step_r;
  logic [2:0] issue_r;
  logic [FILTER_TICK_W-1:0] tick_r;
  state_word_index_t word_r;
  logic read_back_r;
  state_word_index_t read_word_r;
  logic init_use_r;

  // The tag, mode, bit count, sample index and dump length of a profile are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dump_t dump_r;
  loop_profile_t profile_r;
  /* verilator lint_on UNUSEDSIGNAL */
  loop_ch_state_t state_r;
  logic signed [NCO_W-1:0] init_carrier_r;
  logic [NCO_W-1:0] init_code_r;

  logic signed [NORM_W-1:0] i1_r;
  logic signed [NORM_W-1:0] q1_r;
  logic signed [NORM_W-1:0] i2_r;
  logic signed [NORM_W-1:0] q2_r;

  logic signed [LOOP_MUL_W-1:0] lock_ratio_r;
  logic signed [LOOP_MUL_W-1:0] fll_ratio_r;
  logic [QUOTIENT_W-1:0] cn0_ratio_r;
  logic signed [LOOP_MUL_W-1:0] dll_ratio_r;
  logic div_started_r;
  logic signed [LOOP_MUL_W-1:0] ep_r;

  logic align_r;
  logic push_r;
  logic push_sign_r;
  logic lock_lost_r;
  logic done_r;

  // Prompt and previous prompt
  logic signed [ACC_W-1:0] prev_i_used;
  logic signed [ACC_W-1:0] prev_q_used;
  logic [4:0] norm_shift;
  logic [4:0] norm_shift_r;
  logic signed [NORM_W-1:0] i1_full;
  logic signed [NORM_W-1:0] q1_full;
  logic signed [NORM_W-1:0] i2_full;
  logic signed [NORM_W-1:0] q2_full;

  assign prev_i_used = state_r.prev_valid ? state_r.prev_i : '0;
  assign prev_q_used = state_r.prev_valid ? state_r.prev_q : '0;
  assign norm_shift = max_shift(
      max_shift(
          needed_shift(dump_r.ip), needed_shift(dump_r.qp)
      ),
      max_shift(
          needed_shift(prev_i_used), needed_shift(prev_q_used))
  );
  assign i1_full = NORM_W'(prev_i_used >>> norm_shift_r);
  assign q1_full = NORM_W'(prev_q_used >>> norm_shift_r);
  assign i2_full = NORM_W'(dump_r.ip >>> norm_shift_r);
  assign q2_full = NORM_W'(dump_r.qp >>> norm_shift_r);

  // Lock windows
  logic [WINDOW_W-1:0] lock_window;
  logic [WINDOW_W-1:0] cn0_window;
  assign lock_window = i_cfg.lock_window == '0 ? WINDOW_W'(1) : i_cfg.lock_window;
  assign cn0_window  = i_cfg.cn0_window == '0 ? WINDOW_W'(1) : i_cfg.cn0_window;

  // A flag that is set is judged against the lose threshold, a clear one against the declare threshold
  logic signed [THRESHOLD_W-1:0] lock_threshold;
  logic [THRESHOLD_W-1:0] cn0_threshold;
  assign lock_threshold = state_r.carrier_lock ? i_cfg.lock_lose : i_cfg.lock_threshold;
  assign cn0_threshold  = state_r.code_lock ? i_cfg.cn0_lose : i_cfg.cn0_threshold;

  // Results of the shared units
  loop_product_e mul_tag;
  logic mul_busy;
  logic mul_out_valid;
  logic signed [LOOP_PRODUCT_W-1:0] mul_product;
  logic div_done;
  logic [QUOTIENT_W-1:0] div_quotient;
  logic signed [LOOP_MUL_W-1:0] signed_quotient;
  logic cordic_all_done;
  logic signed [ANGLE_W-1:0] angle_p;
  logic signed [LOCK_SUM_W-1:0] lock_limit;
  logic [LOCK_SUM_W-1:0] cn0_limit;

  // Run the filter and starting rates on one accumulator
  logic stream_valid;
  loop_stream_e stream_op;
  logic filter_last;
  logic signed [INTEG_W-1:0] filter_wide;
  logic filter_w1_write;
  logic filter_w2_write;
  logic filter_v_write;
  logic signed [NCO_W-1:0] filter_carrier;
  logic filter_carrier_write;
  logic [NCO_W-1:0] filter_code;
  logic filter_code_write;

  mrl_loop_filter u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step         (step_r),
      .i_tick         (tick_r),
      .i_length       (dump_r.length_ms),
      .i_profile      (profile_r),
      .i_product      (mul_product),
      .i_w1           (state_r.w1),
      .i_w2           (state_r.w2),
      .i_v            (state_r.v),
      .i_init_code    (init_code_r),
      .o_mul_valid    (stream_valid),
      .o_mul_op       (stream_op),
      .o_last         (filter_last),
      .o_wide         (filter_wide),
      .o_w1_write     (filter_w1_write),
      .o_w2_write     (filter_w2_write),
      .o_v_write      (filter_v_write),
      .o_carrier      (filter_carrier),
      .o_carrier_write(filter_carrier_write),
      .o_code         (filter_code),
      .o_code_write   (filter_code_write)
  );

  // Multiplier, CORDIC and divider with their result registers
  mrl_loop_shared u_shared (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_step           (step_r),
      .i_issue          (issue_r),
      .i_stream_valid   (stream_valid),
      .i_stream_op      (stream_op),
      .i_dump           (dump_r),
      .i_profile        (profile_r),
      .i_init_carrier   (init_carrier_r),
      .i_carrier_step   (state_r.carrier_step),
      .i_i1             (i1_r),
      .i_q1             (q1_r),
      .i_i2             (i2_r),
      .i_q2             (q2_r),
      .i_dll_ratio      (dll_ratio_r),
      .i_fll_ratio      (fll_ratio_r),
      .i_ep             (ep_r),
      .i_lock_threshold (lock_threshold),
      .i_cn0_threshold  (cn0_threshold),
      .i_lock_window    (lock_window),
      .i_cn0_window     (cn0_window),
      .i_div_started    (div_started_r),
      .o_mul_tag        (mul_tag),
      .o_mul_busy       (mul_busy),
      .o_mul_valid      (mul_out_valid),
      .o_product        (mul_product),
      .o_div_done       (div_done),
      .o_quotient       (div_quotient),
      .o_signed_quotient(signed_quotient),
      .o_cordic_done    (cordic_all_done),
      .o_angle          (angle_p),
      .o_lock_limit     (lock_limit),
      .o_cn0_limit      (cn0_limit)
  );

  // Lock windows, bit sync and data bits
  loop_ch_state_t detect_state;
  logic detect_align;
  logic detect_push;
  logic detect_push_sign;
  logic detect_lock_lost;

  mrl_loop_detect u_detect (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_state            (state_r),
      .i_bit_synced       (dump_r.bit_synced),
      .i_length_ms        (dump_r.length_ms),
      .i_ms_in_bit        (dump_r.ms_in_bit),
      .i_ip               (dump_r.ip),
      .i_qp               (dump_r.qp),
      .i_profile          (dump_r.profile),
      .i_lock_ratio       (LOCK_SUM_W'(lock_ratio_r)),
      .i_cn0_ratio        (LOCK_SUM_W'(cn0_ratio_r)),
      .i_lock_limit       (lock_limit),
      .i_cn0_limit        (cn0_limit),
      .i_lock_window      (lock_window),
      .i_cn0_window       (cn0_window),
      .i_bitsync_threshold(i_cfg.bitsync_threshold),
      .i_bitsync_margin   (i_cfg.bitsync_margin),
      .o_state            (detect_state),
      .o_align            (detect_align),
      .o_push             (detect_push),
      .o_push_sign        (detect_push_sign),
      .o_lock_lost        (detect_lock_lost)
  );

  // Read the state words at the start of a service and write them back after its commit
  state_image_t image;
  state_image_t image_loaded;
  state_word_t  read_word;

  assign image = pack_state(state_r);
  assign read_word = state_r.started ? i_ram_rdata : '0;

  always_comb begin
    image_loaded = image;
    image_loaded[read_word_r] = read_word;
  end

  assign o_ram_req = (step_r == S_LOAD && word_r != STATE_WORD_INDEX_W'(STATE_WORDS))
                   || step_r == S_STORE;
  assign o_ram_write = step_r == S_STORE;
  assign o_storing = step_r == S_STORE;
  assign o_ram_word = word_r;
  assign o_ram_wdata = image[word_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_back_r <= 1'b0;
    end else begin
      read_back_r <= o_ram_req && i_ram_grant && !o_ram_write;
    end
  end

  always_ff @(posedge i_clk) begin
    read_word_r <= word_r;
  end

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= S_IDLE;
      issue_r <= '0;
      tick_r <= '0;
      word_r <= '0;
      div_started_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (step_r)
        S_IDLE: begin
          if (i_start) begin
            dump_r <= i_dump;
            state_r <= i_state;
            profile_r <= i_profile;
            init_carrier_r <= i_init_carrier;
            init_code_r <= i_init_code;
            align_r <= 1'b0;
            push_r <= 1'b0;
            push_sign_r <= 1'b0;
            lock_lost_r <= 1'b0;
            issue_r <= '0;
            init_use_r <= i_init_use;
            word_r <= '0;
            step_r <= S_LOAD;
          end
        end

        // Load the channel state, one word in each granted cycle
        S_LOAD: begin
          if (o_ram_req && i_ram_grant) begin
            word_r <= word_r + 1'b1;
          end
          if (read_back_r) begin
            state_r <= unpack_state(image_loaded, state_r);
            if (read_word_r == STATE_WORD_INDEX_W'(STATE_WORDS - 1)) begin
              tick_r <= '0;
              step_r <= init_use_r ? S_INIT : S_RESTART;
            end
          end
        end

        // Starting rates
        S_INIT: begin
          tick_r <= tick_r + 1'b1;
          if (filter_v_write) begin
            state_r.w1 <= {init_carrier_r, 32'h0};
            state_r.w2 <= '0;
            state_r.v  <= filter_wide;
          end
          if (filter_last) begin
            step_r <= S_RESTART;
          end
        end

        // Profile or length change
        S_RESTART: begin
          if (state_r.started && (dump_r.profile != state_r.last_profile
                                  || dump_r.length_ms != state_r.last_length)) begin
            state_r.prev_valid <= 1'b0;
            state_r.lock_count <= '0;
            state_r.lock_acc <= '0;
            state_r.cn0_count <= '0;
            state_r.cn0_acc <= '0;
          end
          step_r <= S_SHIFT;
        end
        S_SHIFT: begin
          norm_shift_r <= norm_shift;
          step_r <= S_NORMALIZE;
        end
        S_NORMALIZE: begin
          i1_r <= NORM_W'(i1_full);
          q1_r <= NORM_W'(q1_full);
          i2_r <= NORM_W'(i2_full);
          q2_r <= NORM_W'(q2_full);
          issue_r <= '0;
          step_r <= S_POWER_ISSUE;
        end

        // Prompt products
        S_POWER_ISSUE: begin
          issue_r <= issue_r + 1'b1;
          if (issue_r == 3'd7) begin
            step_r <= S_POWER_DRAIN;
          end
        end
        S_POWER_DRAIN: begin
          if (issue_r < 3'd3) begin
            issue_r <= issue_r + 1'b1;
          end else if (!mul_busy && !mul_out_valid) begin
            step_r <= S_POWER_SUMS;
          end
        end
        S_POWER_SUMS: begin
          div_started_r <= 1'b0;
          step_r <= S_DIV_LOCK;
        end

        // Ratios
        S_DIV_LOCK: begin
          div_started_r <= 1'b1;
          if (div_done) begin
            lock_ratio_r <= signed_quotient;
            div_started_r <= 1'b0;
            step_r <= S_DIV_FLL;
          end
        end
        S_DIV_FLL: begin
          div_started_r <= 1'b1;
          if (div_done) begin
            fll_ratio_r <= state_r.prev_valid ? signed_quotient : '0;
            div_started_r <= 1'b0;
            step_r <= S_DIV_CN0;
          end
        end
        S_DIV_CN0: begin
          div_started_r <= 1'b1;
          if (div_done) begin
            cn0_ratio_r <= div_quotient;
            div_started_r <= 1'b0;
            step_r <= S_CORDIC_WAIT;
          end
        end
        S_CORDIC_WAIT: begin
          if (cordic_all_done) begin
            step_r <= S_DIV_DLL;
          end
        end
        S_DIV_DLL: begin
          div_started_r <= 1'b1;
          if (div_done) begin
            dll_ratio_r <= signed_quotient;
            issue_r <= '0;
            step_r <= S_ERROR_ISSUE;
          end
        end

        // Discriminator scaling and thresholds
        S_ERROR_ISSUE: begin
          issue_r <= issue_r + 1'b1;
          if (mul_tag == P_CN0_THR) begin
            step_r <= S_ERROR_DRAIN;
          end
        end
        S_ERROR_DRAIN: begin
          if (!mul_busy && !mul_out_valid) begin
            step_r <= S_ERRORS;
          end
        end
        S_ERRORS: begin
          ep_r   <= LOOP_MUL_W'((angle_p + ANGLE_W'(8)) >>> 4);
          tick_r <= '0;
          step_r <= S_FILTER;
        end

        // Run the filter program
        S_FILTER: begin
          tick_r <= tick_r + 1'b1;
          if (filter_w2_write) begin
            state_r.w2 <= filter_wide;
          end
          if (filter_w1_write) begin
            state_r.w1 <= filter_wide;
          end
          if (filter_v_write) begin
            state_r.v <= filter_wide;
          end
          if (filter_carrier_write) begin
            state_r.carrier_step <= filter_carrier;
          end
          if (filter_code_write) begin
            state_r.code_step <= filter_code;
          end
          if (filter_last) begin
            step_r <= S_LOCK;
          end
        end

        // Lock detectors, bit sync and data bits
        S_LOCK: begin
          state_r <= detect_state;
          align_r <= detect_align;
          push_r <= detect_push;
          push_sign_r <= detect_push_sign;
          lock_lost_r <= detect_lock_lost;
          step_r <= S_DONE;
        end
        S_DONE: begin
          done_r <= 1'b1;
          step_r <= S_DECIDE;
        end

        // Write back only a committed service
        S_DECIDE: begin
          word_r <= '0;
          step_r <= i_commit ? S_STORE : S_IDLE;
        end
        S_STORE: begin
          if (i_ram_grant) begin
            word_r <= word_r + 1'b1;
            if (word_r == STATE_WORD_INDEX_W'(STATE_WORDS - 1)) begin
              step_r <= S_IDLE;
            end
          end
        end
        default: step_r <= S_IDLE;
      endcase
    end
  end

  assign o_busy = step_r != S_IDLE;
  assign o_done = done_r;
  assign o_state = state_r;
  assign o_align = align_r;
  assign o_push = push_r;
  assign o_push_sign = push_sign_r;
  assign o_lock_lost = lock_lost_r;

`ifndef SYNTHESIS
  // Service time of the dump in hand
  logic [8:0] service_cycles_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_r == S_IDLE) begin
      service_cycles_r <= '0;
    end else if (service_cycles_r != '1) begin
      service_cycles_r <= service_cycles_r + 1'b1;
    end
  end

  // Engine checks
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == S_IDLE);
  a_store_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r == S_DECIDE && i_commit |=> step_r == S_STORE);
  a_read_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_back_r |-> step_r == S_LOAD);
  a_service_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) service_cycles_r <= 9'd255);
`endif

endmodule
