// Time of day counter, slew and PPS

module mrl_tts_tod_count
  import mrl_tts_pkg::*;
#(
    parameter int PPS_WIDTH_W = 32,
    parameter int PPS_COUNT_W = 32,
    parameter int SKIPPED_W   = 16,
    parameter int SLEW_W      = OFFSET_W + STAMP_FRAC_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // addend terms
    input  logic        [   ADDEND_W-1:0] i_increment,
    input  logic signed [     FRAC_W-1:0] i_rate,
    input  logic signed [      OUT_W-1:0] i_servo_rate,
    input  logic                          i_servo_rate_enable,
    input  logic        [       NS_W-1:0] i_second,
    // set and step
    input  logic                          i_commit_set,
    input  logic                          i_commit_step,
    input  tts_time_t                     i_shadow,
    input  logic                          i_step_valid,
    input  logic signed [   OFFSET_W-1:0] i_step_offset,
    // slew
    input  logic                          i_slew_start,
    input  logic                          i_slew_cancel,
    input  logic signed [   OFFSET_W-1:0] i_slew_offset,
    input  logic        [     FRAC_W-1:0] i_slew_rate,
    // PPS settings
    input  logic                          i_pps_enable,
    input  logic        [PPS_WIDTH_W-1:0] i_pps_width,
    // time of day
    output logic        [      SEC_W-1:0] o_sec,
    output logic        [       NS_W-1:0] o_ns,
    output logic        [     FRAC_W-1:0] o_frac,
    output logic        [     ADDEND_W:0] o_addend,
    output logic                          o_valid,
    // slew state
    output logic signed [     SLEW_W-1:0] o_slew_remain,
    output logic                          o_slew_done,
    // PPS
    output logic                          o_pps,
    output logic                          o_pps_edge,
    output logic        [ RESIDUAL_W-1:0] o_residual,
    output logic        [      SEC_W-1:0] o_pps_sec,
    output logic        [PPS_COUNT_W-1:0] o_pps_count,
    output logic        [  SKIPPED_W-1:0] o_pps_skipped
);

  localparam int SUBSEC_W = NS_W + FRAC_W;
  localparam int OFFSET_SUBSEC_W = NS_W + STAMP_FRAC_W;
  localparam int JUMP_W = OFFSET_SUBSEC_W + 3;
  localparam int SUM_W = SUBSEC_W + 2;
  localparam int ADDEND_SUM_W = ADDEND_W + 2;
  localparam int AMOUNT_W = FRAC_W + 1;
  localparam int LOW_W = FRAC_W;
  localparam int ADJUST_W = 3;
  localparam logic [2*SUM_W-1:0] CARRY_IN = {SUM_W'(1), SUM_W'(0)};

  // Time of day
  logic        [          SEC_W-1:0] sec_r;
  logic        [           NS_W-1:0] ns_r;
  logic        [         FRAC_W-1:0] frac_r;
  logic        [         ADDEND_W:0] addend_r;
  logic                              valid_r;

  // Set or step waiting for the next cycle
  logic                              jump_set_r;
  logic                              jump_step_r;
  logic        [          SEC_W-1:0] jump_sec_r;
  logic signed [       ADJUST_W-1:0] jump_adjust_r;
  logic        [OFFSET_SUBSEC_W-1:0] jump_subsec_r;

  // Slew
  logic signed [         SLEW_W-1:0] slew_r;

  // PPS
  logic                              pps_r;
  logic                              pps_edge_r;
  logic        [    PPS_WIDTH_W-1:0] pps_remain_r;
  logic        [     RESIDUAL_W-1:0] residual_r;
  logic        [          SEC_W-1:0] pps_sec_r;
  logic                              pps_skip_r;
  logic        [    PPS_COUNT_W-1:0] pps_count_r;
  logic        [      SKIPPED_W-1:0] pps_skipped_r;

  logic        [          SUM_W-1:0] servo_row;
  logic        [          SUM_W-1:0] shadow_row;
  logic        [          SUM_W-1:0] second_row;
  logic        [        2*SUM_W-1:0] under_rows;
  logic        [        2*SUM_W-1:0] over_rows;
  logic        [          SUM_W-1:0] servo_wrapped;
  logic        [          SUM_W-1:0] both_stay;
  logic        [          SUM_W-1:0] both_under;
  logic        [          SUM_W-1:0] both_over;
  logic signed [       ADJUST_W-1:0] servo_adjust;
  logic        [OFFSET_SUBSEC_W-1:0] servo_subsec;
  logic signed [       ADJUST_W-1:0] both_adjust;
  logic        [OFFSET_SUBSEC_W-1:0] both_subsec;

  logic                              slew_active;
  logic                              slew_positive;
  logic                              slew_fits_low;
  logic                              slew_wraps_low;
  logic signed [         SLEW_W-1:0] slew_less;
  logic signed [         SLEW_W-1:0] slew_more;
  logic                              slew_last;
  logic signed [       AMOUNT_W-1:0] slew_amount;
  logic signed [         SLEW_W-1:0] slew_next;

  logic signed [          OUT_W-1:0] servo_term;
  logic        [        2*SUM_W-1:0] addend_first;
  logic        [        2*SUM_W-1:0] addend_rows;
  logic        [          SUM_W-1:0] addend_total;
  logic signed [   ADDEND_SUM_W-1:0] addend_sum;
  logic        [         ADDEND_W:0] addend_next;

  logic        [        2*SUM_W-1:0] time_rows;
  logic        [        2*SUM_W-1:0] once_rows;
  logic        [        2*SUM_W-1:0] twice_rows;
  logic        [          SUM_W-1:0] sum_stay;
  logic        [          SUM_W-1:0] sum_once;
  logic        [          SUM_W-1:0] sum_twice;
  logic                              carry_once;
  logic                              carry_twice;
  logic        [        2*SUM_W-1:0] sec_stay_rows;
  logic        [        2*SUM_W-1:0] sec_once_rows;
  logic        [        2*SUM_W-1:0] sec_twice_rows;
  logic        [          SUM_W-1:0] sec_stay;
  logic        [          SUM_W-1:0] sec_once;
  logic        [          SUM_W-1:0] sec_twice;
  logic        [          SEC_W-1:0] sec_next;
  logic        [       SUBSEC_W-1:0] subsec_next;
  logic                              jumping;
  logic                              boundary;
  logic                              pps_rise;
  logic        [           NS_W-1:0] boundary_ns;
  logic        [     RESIDUAL_W-1:0] boundary_residual;

  // Reduce three rows to a sum row and a carry row
  // Multi-operand sums are written as carry-save rows feeding one two-operand adder, because the
  // synthesis flow maps a plain sum of three or four terms to a much slower chain.
  function automatic logic [2*SUM_W-1:0] carry_save(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third);
    logic [SUM_W-2:0] majority;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
        (second[SUM_W-2:0] & third[SUM_W-2:0]);
    return {majority, 1'b0, first ^ second ^ third};
  endfunction

  function automatic logic [SUM_W-1:0] add_rows(input logic [2*SUM_W-1:0] rows);
    return rows[2*SUM_W-1:SUM_W] + rows[SUM_W-1:0];
  endfunction

  // Normalize the offsets of this cycle's steps
  // A servo step lies within one second of zero and a commit step's sub-second part within
  // [0, S), so their sum needs at most one carry or borrow. Every candidate is formed from
  // registers and the servo offset, and the commit decision, which comes late from the written
  // value, and the servo strobe only select among them. The carry or borrow is kept as a small
  // adjustment and added to the seconds in the next cycle, so no incrementer follows the selection.
  assign servo_row = SUM_W'(i_step_offset);
  assign shadow_row = SUM_W'({i_shadow.ns, i_shadow.frac});
  assign second_row = SUM_W'({i_second, {STAMP_FRAC_W{1'b0}}});
  assign under_rows = carry_save(shadow_row, servo_row, second_row);
  assign over_rows = carry_save(shadow_row, servo_row, ~second_row);

  assign servo_wrapped = servo_row + second_row;
  assign both_stay = shadow_row + servo_row;
  assign both_under = add_rows(under_rows);
  assign both_over = add_rows(over_rows | CARRY_IN);

  always_comb begin
    if (servo_row[JUMP_W-1]) begin
      servo_adjust = -ADJUST_W'(1);
      servo_subsec = servo_wrapped[OFFSET_SUBSEC_W-1:0];
    end else begin
      servo_adjust = '0;
      servo_subsec = servo_row[OFFSET_SUBSEC_W-1:0];
    end
  end

  always_comb begin
    if (both_stay[JUMP_W-1]) begin
      both_adjust = -ADJUST_W'(1);
      both_subsec = both_under[OFFSET_SUBSEC_W-1:0];
    end else if (!both_over[JUMP_W-1]) begin
      both_adjust = ADJUST_W'(1);
      both_subsec = both_over[OFFSET_SUBSEC_W-1:0];
    end else begin
      both_adjust = '0;
      both_subsec = both_stay[OFFSET_SUBSEC_W-1:0];
    end
  end

  // Hold the set or step for the cycle that applies it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_set_r <= 1'b0;
      jump_step_r <= 1'b0;
      jump_sec_r <= '0;
      jump_adjust_r <= '0;
      jump_subsec_r <= '0;
    end else begin
      jump_set_r  <= i_commit_set;
      jump_step_r <= !i_commit_set && (i_commit_step || i_step_valid);
      // A commit step alone needs no normalization, because a commit is refused unless the shadow
      // nanoseconds are below S.
      if (i_commit_set || (i_commit_step && !i_step_valid)) begin
        jump_sec_r <= i_shadow.sec;
        jump_adjust_r <= '0;
        jump_subsec_r <= {i_shadow.ns, i_shadow.frac};
      end else if (i_commit_step) begin
        jump_sec_r <= i_shadow.sec;
        jump_adjust_r <= both_adjust;
        jump_subsec_r <= both_subsec;
      end else if (i_step_valid) begin
        jump_sec_r <= '0;
        jump_adjust_r <= servo_adjust;
        jump_subsec_r <= servo_subsec;
      end else begin
        jump_sec_r <= '0;
        jump_adjust_r <= '0;
        jump_subsec_r <= '0;
      end
    end
  end

  // Take this cycle's slew amount
  // The last amount is found on the low word alone, because |Q| can only be within the rate when
  // the high word of Q is all zeros or all ones.
  assign slew_active = slew_r != '0;
  assign slew_positive = !slew_r[SLEW_W-1];
  assign slew_fits_low = slew_r[LOW_W-1:0] <= i_slew_rate;
  assign slew_wraps_low = ({1'b0, slew_r[LOW_W-1:0]} + {1'b0, i_slew_rate}) >> LOW_W != '0;
  assign slew_last = slew_positive ? (slew_r[SLEW_W-1:LOW_W] == '0 && slew_fits_low) :
      (slew_r[SLEW_W-1:LOW_W] == '1 && slew_wraps_low);
  assign slew_less = slew_r - $signed({{(SLEW_W - FRAC_W) {1'b0}}, i_slew_rate});
  assign slew_more = slew_r + $signed({{(SLEW_W - FRAC_W) {1'b0}}, i_slew_rate});

  always_comb begin
    if (!slew_active) begin
      slew_amount = '0;
    end else if (slew_last) begin
      slew_amount = slew_r[AMOUNT_W-1:0];
    end else if (slew_positive) begin
      slew_amount = $signed({1'b0, i_slew_rate});
    end else begin
      slew_amount = -$signed({1'b0, i_slew_rate});
    end
  end

  always_comb begin
    if (i_slew_start) begin
      slew_next = $signed({i_slew_offset, {STAMP_FRAC_W{1'b0}}});
    end else if (i_slew_cancel || !slew_active || slew_last) begin
      slew_next = '0;
    end else if (slew_positive) begin
      slew_next = slew_less;
    end else begin
      slew_next = slew_more;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_r <= '0;
    end else begin
      slew_r <= slew_next;
    end
  end

  // A start with a zero offset has nothing to add, so it is done at once
  assign o_slew_done = (slew_active && slew_last && !i_slew_cancel) ||
      (i_slew_start && i_slew_offset == '0);
  assign o_slew_remain = slew_r;

  // Load the addend
  // The sum can only go negative when the rate and the servo rate are both near their negative
  // limit, and it is clamped at zero there so that time never runs backward.
  assign servo_term = i_servo_rate_enable ? i_servo_rate : '0;
  assign addend_first = carry_save(SUM_W'(i_increment), SUM_W'(i_rate), SUM_W'(servo_term));
  assign addend_rows = carry_save(
      addend_first[SUM_W-1:0], addend_first[2*SUM_W-1:SUM_W], SUM_W'(slew_amount)
  );
  assign addend_total = add_rows(addend_rows);
  assign addend_sum = addend_total[ADDEND_SUM_W-1:0];
  assign addend_next = addend_sum < 0 ? '0 : addend_sum[ADDEND_W:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_r <= '0;
    end else begin
      addend_r <= addend_next;
    end
  end

  // Form the three candidate sums in parallel
  // The carry at S takes the sum less S, and a step can need a second carry. Each candidate has its
  // own adder so that the carry only selects among finished sums. S is subtracted as its
  // complement with the carry-in on the free bit of the carry row.
  assign time_rows = carry_save(
      {
        2'b00, ns_r, frac_r
      },
      SUM_W'(addend_r),
      {
        2'b00, jump_subsec_r, {(FRAC_W - STAMP_FRAC_W) {1'b0}}
      }
  );
  assign once_rows = carry_save(
      time_rows[SUM_W-1:0], time_rows[2*SUM_W-1:SUM_W], ~{2'b00, i_second, {FRAC_W{1'b0}}}
  ) | CARRY_IN;
  assign twice_rows = carry_save(
      time_rows[SUM_W-1:0], time_rows[2*SUM_W-1:SUM_W], ~{1'b0, i_second, {(FRAC_W + 1) {1'b0}}}
  ) | CARRY_IN;
  assign sum_stay = add_rows(time_rows);
  assign sum_once = add_rows(once_rows);
  assign sum_twice = add_rows(twice_rows);
  assign carry_once = !sum_once[SUM_W-1];
  assign carry_twice = !sum_twice[SUM_W-1] && jump_step_r;

  // Add the seconds with the step's adjustment and each carry count
  assign sec_stay_rows = carry_save(SUM_W'(sec_r), SUM_W'(jump_sec_r), SUM_W'(jump_adjust_r));
  assign sec_once_rows = carry_save(
      SUM_W'(sec_r), SUM_W'(jump_sec_r), SUM_W'(jump_adjust_r + ADJUST_W'(1))
  );
  assign sec_twice_rows = carry_save(
      SUM_W'(sec_r), SUM_W'(jump_sec_r), SUM_W'(jump_adjust_r + ADJUST_W'(2))
  );
  assign sec_stay = add_rows(sec_stay_rows);
  assign sec_once = add_rows(sec_once_rows);
  assign sec_twice = add_rows(sec_twice_rows);

  always_comb begin
    if (jump_set_r) begin
      sec_next = jump_sec_r;
      subsec_next = {jump_subsec_r, {(FRAC_W - STAMP_FRAC_W) {1'b0}}};
    end else if (carry_twice) begin
      sec_next = sec_twice[SEC_W-1:0];
      subsec_next = sum_twice[SUBSEC_W-1:0];
    end else if (carry_once) begin
      sec_next = sec_once[SEC_W-1:0];
      subsec_next = sum_once[SUBSEC_W-1:0];
    end else begin
      sec_next = sec_stay[SEC_W-1:0];
      subsec_next = sum_stay[SUBSEC_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_r <= '0;
      ns_r <= '0;
      frac_r <= '0;
      valid_r <= 1'b0;
    end else begin
      sec_r <= sec_next;
      {ns_r, frac_r} <= subsec_next;
      if (jump_set_r) begin
        valid_r <= 1'b1;
      end
    end
  end

  // Find a second boundary that may make an edge
  // Without a step the carry takes the sum less S, so the residual and the edge's seconds come
  // straight from that candidate rather than from the selected time.
  assign jumping = jump_set_r || jump_step_r;
  assign boundary = carry_once && !jumping;
  assign pps_rise = boundary && i_pps_enable && !pps_r;
  assign boundary_ns = sum_once[SUBSEC_W-1:FRAC_W];
  assign boundary_residual = boundary_ns[NS_W-1:4] != '0 ? '1 :
      {boundary_ns[3:0], sum_once[FRAC_W-1:FRAC_W-STAMP_FRAC_W]};

  // Drive the pulse and record its edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_r <= 1'b0;
      pps_edge_r <= 1'b0;
      pps_remain_r <= '0;
      residual_r <= '0;
      pps_sec_r <= '0;
      pps_skip_r <= 1'b0;
      pps_count_r <= '0;
      pps_skipped_r <= '0;
    end else begin
      pps_edge_r <= pps_rise;
      pps_skip_r <= boundary && i_pps_enable && pps_r;
      if (pps_rise) begin
        pps_r <= 1'b1;
        pps_remain_r <= i_pps_width - 1'b1;
        residual_r <= boundary_residual;
        pps_sec_r <= sec_once[SEC_W-1:0];
      end else if (pps_r) begin
        if (pps_remain_r == '0) begin
          pps_r <= 1'b0;
        end else begin
          pps_remain_r <= pps_remain_r - 1'b1;
        end
      end

      // Count from the registered flags, one cycle after the carry
      if (pps_edge_r) begin
        pps_count_r <= pps_count_r + 1'b1;
      end
      if (pps_skip_r && pps_skipped_r != '1) begin
        pps_skipped_r <= pps_skipped_r + 1'b1;
      end
    end
  end

  // Keep the outputs low in reset
  assign o_sec = sec_r;
  assign o_ns = ns_r;
  assign o_frac = frac_r;
  assign o_addend = addend_r;
  assign o_valid = valid_r && i_rst_n;
  assign o_pps = pps_r && i_rst_n;
  assign o_pps_edge = pps_edge_r;
  assign o_residual = residual_r;
  assign o_pps_sec = pps_sec_r;
  assign o_pps_count = pps_count_r;
  assign o_pps_skipped = pps_skipped_r;

  wire unused_ok = &{
    1'b0,
    servo_wrapped[SUM_W-1:OFFSET_SUBSEC_W],
    both_stay[SUM_W-1:JUMP_W],
    both_stay[JUMP_W-2:OFFSET_SUBSEC_W],
    both_under[SUM_W-1:OFFSET_SUBSEC_W],
    both_over[SUM_W-1:JUMP_W],
    both_over[JUMP_W-2:OFFSET_SUBSEC_W],
    servo_row[SUM_W-1:JUMP_W],
    servo_row[JUMP_W-2:OFFSET_SUBSEC_W],
    addend_total[SUM_W-1:ADDEND_SUM_W],
    sum_stay[SUM_W-1:SUBSEC_W],
    sum_once[SUM_W-2:SUBSEC_W],
    sum_twice[SUM_W-2:SUBSEC_W],
    sec_stay[SUM_W-1:SEC_W],
    sec_once[SUM_W-1:SEC_W],
    sec_twice[SUM_W-1:SEC_W]
  };

`ifndef SYNTHESIS
  // Time of day after one cycle, from the formulas of the specification
  // A step is one sum normalized into [0, S) with as many carries or borrows as it needs. The
  // sum is shifted up by one second so that every carry count is a comparison. The top bit tells
  // that the 48-bit second count wrapped.
  function automatic logic [SEC_W+SUBSEC_W:0] model_time(
      input logic [SEC_W-1:0] sec, input logic [SUBSEC_W-1:0] subsec,
      input logic [ADDEND_W:0] addend, input logic [NS_W-1:0] second, input logic set,
      input logic step, input logic servo, input tts_time_t shadow,
      input logic signed [OFFSET_W-1:0] offset);
    logic        [SUM_W+3:0] total;
    logic        [SUM_W+3:0] second_wide;
    logic        [SUM_W+3:0] second_three;
    logic        [      2:0] carries;
    logic signed [SEC_W+1:0] sec_wide;
    if (set) begin
      return {1'b0, shadow.sec, shadow.ns, shadow.frac, {(FRAC_W - STAMP_FRAC_W) {1'b0}}};
    end
    second_wide = (SUM_W + 4)'({second, {FRAC_W{1'b0}}});
    total = (SUM_W + 4)'(subsec) + (SUM_W + 4)'(addend);
    if (!step && !servo) begin
      if (total >= second_wide) begin
        return {sec == '1, sec + 1'b1, SUBSEC_W'(total - second_wide)};
      end
      return {1'b0, sec, SUBSEC_W'(total)};
    end
    if (step) begin
      total = total + (SUM_W + 4)'({shadow.ns, shadow.frac, {(FRAC_W - STAMP_FRAC_W) {1'b0}}});
    end
    if (servo) begin
      total = total + (SUM_W + 4)'($signed({offset, {(FRAC_W - STAMP_FRAC_W) {1'b0}}}));
    end
    total = total + second_wide;
    second_three = second_wide + (second_wide << 1);
    carries = 3'(total >= second_wide) + 3'(total >= second_wide << 1) +
        3'(total >= second_three) + 3'(total >= second_wide << 2);
    case (carries)
      3'd1: total = total - second_wide;
      3'd2: total = total - (second_wide << 1);
      3'd3: total = total - second_three;
      3'd4: total = total - (second_wide << 2);
      default: ;
    endcase
    sec_wide = $signed({2'b00, sec}) + (step ? (SEC_W + 2)'($signed(shadow.sec)) : '0) +
        $signed({{(SEC_W - 1) {1'b0}}, carries}) - 1'sb1;
    return {sec_wide[SEC_W+1:SEC_W] != '0, sec_wide[SEC_W-1:0], SUBSEC_W'(total)};
  endfunction

  // Slew amount of one cycle, sign(Q) times min(|Q|, rate)
  function automatic logic signed [AMOUNT_W-1:0] model_amount(
      input logic signed [SLEW_W-1:0] remain, input logic [FRAC_W-1:0] rate);
    logic [SLEW_W-1:0] size;
    size = remain < 0 ? SLEW_W'(-remain) : SLEW_W'(remain);
    if (size <= SLEW_W'(rate)) begin
      return AMOUNT_W'(remain);
    end
    return remain < 0 ? -$signed({1'b0, rate}) : $signed({1'b0, rate});
  endfunction

  // Track the commits and steps of the last two cycles
  logic                             check_valid_r;
  logic                             check_set_r;
  logic                             check_step_r;
  logic                             check_servo_r;
  tts_time_t                        check_shadow_r;
  logic signed [      OFFSET_W-1:0] check_offset_r;
  logic                             expect_valid_r;
  logic                             expect_jump_r;
  logic                             expect_normal_r;
  logic                             expect_back_r;
  logic        [  SEC_W+SUBSEC_W:0] expect_time_r;
  logic        [SEC_W+SUBSEC_W-1:0] expect_before_r;
  logic        [          NS_W-1:0] expect_second_r;
  logic signed [        SLEW_W-1:0] model_slew_r;
  logic signed [      AMOUNT_W-1:0] model_step_amount;
  logic signed [  ADDEND_SUM_W-1:0] model_addend_sum;
  logic        [        ADDEND_W:0] model_addend_r;
  logic        [SEC_W+SUBSEC_W-1:0] time_now;
  logic                             second_wrap;
  logic                             sums_plain;

  assign time_now = {sec_r, ns_r, frac_r};

  // Each carry-save sum equals the plain sum
  assign sums_plain = sum_stay == {2'b00, ns_r, frac_r} + SUM_W'(addend_r) +
      {2'b00, jump_subsec_r, {(FRAC_W - STAMP_FRAC_W) {1'b0}}} &&
      sum_once == sum_stay - {2'b00, i_second, {FRAC_W{1'b0}}} &&
      sum_twice == sum_stay - {1'b0, i_second, {(FRAC_W + 1) {1'b0}}} &&
      sec_stay == SUM_W'(sec_r) + SUM_W'(jump_sec_r) + SUM_W'(jump_adjust_r) &&
      sec_once == sec_stay + 1'b1 && sec_twice == sec_stay + SUM_W'(2) &&
      both_under == both_stay + second_row && both_over == both_stay - second_row &&
      addend_total == SUM_W'(i_increment) + SUM_W'(i_rate) + SUM_W'(servo_term) +
      SUM_W'(slew_amount);

  // A wrap of the 48-bit second count is the one way forward that reads smaller
  assign second_wrap = expect_time_r[SEC_W+SUBSEC_W];
  assign model_step_amount = model_slew_r == '0 ? '0 : model_amount(model_slew_r, i_slew_rate);
  assign model_addend_sum = ADDEND_SUM_W'(i_increment) + ADDEND_SUM_W'(i_rate) +
      (i_servo_rate_enable ? ADDEND_SUM_W'(i_servo_rate) : '0) + ADDEND_SUM_W'(model_step_amount);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r  <= 1'b0;
      expect_valid_r <= 1'b0;
      model_slew_r   <= '0;
      model_addend_r <= '0;
    end else begin
      check_valid_r <= 1'b1;
      check_set_r <= i_commit_set;
      check_step_r <= i_commit_step;
      check_servo_r <= i_step_valid;
      check_shadow_r <= i_shadow;
      check_offset_r <= i_step_offset;

      expect_valid_r <= check_valid_r;
      expect_jump_r <= check_set_r || check_step_r || check_servo_r;
      expect_normal_r <= ns_r < i_second;
      expect_back_r <= check_set_r || (check_servo_r && check_offset_r < 0) ||
          (check_step_r && check_shadow_r.sec[SEC_W-1]);
      expect_time_r <= model_time(
          sec_r,
          {
            ns_r, frac_r
          },
          addend_r,
          i_second,
          check_set_r,
          check_step_r,
          check_servo_r,
          check_shadow_r,
          check_offset_r
      );
      expect_before_r <= time_now;
      expect_second_r <= i_second;

      if (i_slew_start) begin
        model_slew_r <= $signed({i_slew_offset, {STAMP_FRAC_W{1'b0}}});
      end else if (i_slew_cancel) begin
        model_slew_r <= '0;
      end else begin
        model_slew_r <= model_slew_r - SLEW_W'(model_step_amount);
      end
      model_addend_r <= model_addend_sum < 0 ? '0 : model_addend_sum[ADDEND_W:0];
    end
  end

`ifdef FORMAL
  // Keep servo steps within the range the servo guarantees
  always @(posedge i_clk) begin
    if (i_rst_n && i_step_valid) begin
      assume (i_step_offset < $signed({2'b00, i_second, {STAMP_FRAC_W{1'b0}}}) &&
              i_step_offset > -$signed({2'b00, i_second, {STAMP_FRAC_W{1'b0}}}));
    end
  end

  // Check every carry-save sum against the plain sum it replaces
  // The step proof takes these as proven by their own job, so that its solver works on whole sums.
  always @(*) begin
    if (i_rst_n) begin
`ifdef FORMAL_SUMS_PROVEN
      assume (sums_plain);
`else
      assert (sums_plain);
`endif
    end
  end

`ifndef FORMAL_SUMS_ONLY
  // Prove the step, the set, the plain advance, the slew and the addend
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!expect_valid_r || (expect_jump_r && !expect_normal_r) || time_now == expect_time_r[SEC_W+SUBSEC_W-1:0]);
      assert (!expect_valid_r || expect_back_r || time_now >= expect_before_r || second_wrap);
      assert (!expect_valid_r || !expect_normal_r || i_second != expect_second_r ||
              ns_r < i_second);
      assert (slew_r == model_slew_r);
      assert (addend_r == model_addend_r);
      assert (slew_amount <= $signed(
          {1'b0, i_slew_rate}
      ) && slew_amount >= -$signed(
          {1'b0, i_slew_rate}
      ));
      assert (jump_step_r || jump_set_r ||
              (jump_sec_r == '0 && jump_adjust_r == '0 && jump_subsec_r == '0));
      assert (!check_valid_r || !check_servo_r || i_second == expect_second_r);
      assert (!i_commit_step || i_shadow.ns < i_second);
    end
  end

`endif

  // Reach a set, a step of each kind and a step across two carries
  always @(posedge i_clk) begin
    if (i_rst_n && expect_valid_r) begin
      cover (expect_normal_r && check_set_r);
      cover (expect_normal_r && jump_step_r && carry_twice);
      cover (expect_normal_r && check_servo_r && check_step_r);
      cover (expect_normal_r && expect_back_r && !check_set_r);
    end
  end
`else
  // Step, set and advance against the formulas
  property p_time_formula;
    @(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r && (!expect_jump_r || expect_normal_r) |-> time_now == expect_time_r[SEC_W+SUBSEC_W-1:0];
  endproperty
  assert property (p_time_formula);

  property p_time_forward;
    @(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r && !expect_back_r && !second_wrap |-> time_now >= expect_before_r;
  endproperty
  assert property (p_time_forward);

  property p_sums_plain;
    @(posedge i_clk) disable iff (!i_rst_n) sums_plain;
  endproperty
  assert property (p_sums_plain);

  property p_time_normal;
    @(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r && expect_normal_r && i_second == expect_second_r |-> ns_r < i_second;
  endproperty
  assert property (p_time_normal);

  property p_slew_model;
    @(posedge i_clk) disable iff (!i_rst_n) slew_r == model_slew_r;
  endproperty
  assert property (p_slew_model);

  property p_addend_model;
    @(posedge i_clk) disable iff (!i_rst_n) addend_r == model_addend_r;
  endproperty
  assert property (p_addend_model);

  property p_jump_clear;
    @(posedge i_clk) disable iff (!i_rst_n)
      !jump_step_r && !jump_set_r |-> jump_sec_r == '0 && jump_adjust_r == '0 && jump_subsec_r == '0;
  endproperty
  assert property (p_jump_clear);

  property p_servo_step_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> i_step_offset < $signed(
        {2'b00, i_second, {STAMP_FRAC_W{1'b0}}}
    ) && i_step_offset > -$signed(
        {2'b00, i_second, {STAMP_FRAC_W{1'b0}}}
    );
  endproperty
  assert property (p_servo_step_range);

  property p_commit_step_normal;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit_step |-> i_shadow.ns < i_second;
  endproperty
  assert property (p_commit_step_normal);

  property p_pps_width;
    @(posedge i_clk) disable iff (!i_rst_n) pps_rise |=> pps_r && pps_remain_r == $past(
        i_pps_width
    ) - 1'b1;
  endproperty
  assert property (p_pps_width);

  property p_edge_only_when_low;
    @(posedge i_clk) disable iff (!i_rst_n) pps_edge_r |-> $past(
        !pps_r
    ) && pps_r;
  endproperty
  assert property (p_edge_only_when_low);
`endif
`endif

endmodule
