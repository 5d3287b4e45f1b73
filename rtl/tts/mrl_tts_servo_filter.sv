// Servo error and filter datapath

module mrl_tts_servo_filter
  import mrl_tts_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // update
    input  logic                                 i_start,
    input  tts_servo_source_e                    i_source,
    input  logic                                 i_align,
    input  logic signed       [     ERROR_W-1:0] i_measure,
    input  logic                                 i_cancel,
    output logic                                 o_busy,
    output logic                                 o_done,
    // settings
    input  logic signed       [ GAIN_MANT_W-1:0] i_kp_mant,
    input  logic              [GAIN_SHIFT_W-1:0] i_kp_shift,
    input  logic signed       [ GAIN_MANT_W-1:0] i_ki_mant,
    input  logic              [GAIN_SHIFT_W-1:0] i_ki_shift,
    input  logic              [       OUT_W-2:0] i_out_limit,
    input  logic              [       OUT_W-2:0] i_int_limit,
    input  logic signed       [  REG_DATA_W-1:0] i_setpoint,
    input  logic              [  REG_DATA_W-1:0] i_setpoint_slew,
    input  logic              [  REG_DATA_W-1:0] i_step_threshold,
    input  logic              [  REG_DATA_W-1:0] i_lock_threshold,
    input  logic              [  REG_DATA_W-1:0] i_unlock_threshold,
    input  logic              [             3:0] i_average_shift,
    input  logic              [        NS_W-1:0] i_second,
    // committed state
    input  logic signed       [    UNWRAP_W-1:0] i_target,
    input  logic signed       [  REG_DATA_W-1:0] i_cycles,
    input  logic signed       [     INTEG_W-1:0] i_integ,
    input  logic signed       [     INTEG_W-1:0] i_average,
    // results, held from the commit step until the next start
    output logic signed       [     ERROR_W-1:0] o_error,
    output logic signed       [       OUT_W-1:0] o_error_sat,
    output logic              [     ERROR_W-1:0] o_magnitude,
    output logic signed       [    UNWRAP_W-1:0] o_target,
    output logic signed       [  REG_DATA_W-1:0] o_cycles,
    output logic signed       [     INTEG_W-1:0] o_integ,
    output logic signed       [       OUT_W-1:0] o_out,
    output logic                                 o_out_clamped,
    output logic signed       [     INTEG_W-1:0] o_average,
    output logic                                 o_step_over,
    output logic                                 o_step_in_range,
    output logic                                 o_lock_in,
    output logic                                 o_unlock
);

  localparam int SUM_W = INTEG_W + 2;
  localparam int PRODUCT_W = GAIN_MANT_W + OUT_W;
  localparam int STEPS = 18;
  localparam logic signed [OUT_W-1:0] SAT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] SAT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  // Program steps, numbered by the cycle after the update strobe
  localparam int STEP_GOAL = 1;
  localparam int STEP_DIFF = 2;
  localparam int STEP_SLEW_TEST = 3;
  localparam int STEP_SLEW = 4;
  localparam int STEP_ERROR = 5;
  localparam int STEP_MAGNITUDE = 6;
  localparam int STEP_STEP_TEST = 7;
  localparam int STEP_LOCK_TEST = 8;
  localparam int STEP_UNLOCK_TEST = 9;
  localparam int STEP_RANGE_TEST = 10;
  localparam int STEP_INTEG = 11;
  localparam int STEP_INTEG_LIMIT = 12;
  localparam int STEP_SUM = 13;
  localparam int STEP_OUT_LIMIT = 14;
  localparam int STEP_AVERAGE_DIFF = 15;
  localparam int STEP_AVERAGE_SHIFT = 16;
  localparam int STEP_AVERAGE = 17;
  localparam int STEP_COMMIT = 18;

  // Sequencer, one bit per step so that no select waits for a decoder
  logic [STEPS:1] step_r;
  tts_servo_source_e source_r;
  logic align_r;

  // Scratch registers. The goal register later holds |e|, and the measurement register the
  // proportional term, because their uses never overlap.
  logic signed [ERROR_W-1:0] measure_r;
  logic signed [ERROR_W-1:0] goal_r;
  logic signed [SUM_W-1:0] acc_r;
  logic signed [SUM_W-1:0] shifted_r;
  logic diff_negative_r;
  logic within_r;
  logic pulse_late_r;

  // Results
  logic signed [UNWRAP_W-1:0] target_r;
  logic signed [REG_DATA_W-1:0] cycles_r;
  logic signed [ERROR_W-1:0] error_r;
  logic signed [OUT_W-1:0] error_sat_r;
  logic signed [INTEG_W-1:0] integ_r;
  logic signed [OUT_W-1:0] out_r;
  logic out_clamped_r;
  logic step_over_r;
  logic step_in_range_r;
  logic lock_in_r;
  logic unlock_r;

  // Adder and its operands
  logic signed [SUM_W-1:0] operand_a;
  logic signed [SUM_W-1:0] operand_b;
  logic invert_b;
  logic carry_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W:0] sum_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum;

  // Multiplier and shifter
  logic mult_valid;
  logic gain_kp_r;
  logic product_valid;
  logic signed [GAIN_MANT_W-1:0] mult_gain;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [SUM_W-1:0] shift_in;
  logic [GAIN_SHIFT_W-1:0] shift_amount;
  logic signed [SUM_W-1:0] shift_out;

  // Clamp tests
  logic signed [SUM_W-INTEG_FRAC_W-1:0] integ_whole;
  logic signed [SUM_W-INTEG_FRAC_W:0] integ_over_test;
  logic signed [SUM_W-INTEG_FRAC_W:0] integ_under_test;
  logic signed [SUM_W:0] out_over_test;
  logic signed [SUM_W:0] out_under_test;
  logic integ_over;
  logic integ_under;
  logic out_over;
  logic out_under;

  logic signed [ERROR_W-1:0] second_scaled;
  logic signed [ERROR_W-1:0] second_half;
  logic is_dmtd;
  logic is_pulse;
  logic [REG_DATA_W-1:0] threshold;

  assign is_dmtd = source_r == SOURCE_DMTD;
  assign is_pulse = source_r == SOURCE_PULSE;
  assign second_scaled = ERROR_W'({i_second, 16'h0});
  assign second_half = ERROR_W'({i_second, 15'h0});

  // Step through the program
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-1:1], i_start};
    end
  end

  assign o_busy = |step_r;
  assign o_done = step_r[STEP_COMMIT];

  // Select the adder operands
  always_comb begin
    if (step_r[STEP_STEP_TEST]) begin
      threshold = i_step_threshold;
    end else if (step_r[STEP_LOCK_TEST]) begin
      threshold = i_lock_threshold;
    end else begin
      threshold = i_unlock_threshold;
    end
  end

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    invert_b  = 1'b0;
    carry_in  = 1'b0;
    unique0 case (1'b1)
      step_r[STEP_GOAL]: begin
        if (is_pulse) begin
          operand_a = SUM_W'(measure_r);
          operand_b = SUM_W'(second_half);
          invert_b  = 1'b1;
          carry_in  = 1'b1;
        end else if (align_r) begin
          operand_a = SUM_W'(measure_r);
          operand_b = SUM_W'(i_setpoint);
          invert_b  = 1'b1;
          carry_in  = 1'b1;
        end else begin
          operand_a = SUM_W'($signed({i_cycles, 16'h0}));
          operand_b = SUM_W'(i_setpoint);
        end
      end
      step_r[STEP_DIFF]: begin
        if (is_pulse) begin
          operand_a = pulse_late_r ? SUM_W'(second_scaled) : '0;
          operand_b = SUM_W'(measure_r);
          invert_b  = 1'b1;
          carry_in  = 1'b1;
        end else if (align_r) begin
          operand_a = SUM_W'($signed(acc_r[ERROR_W-1:INTEG_FRAC_W]));
          carry_in  = acc_r[INTEG_FRAC_W-1];
        end else begin
          operand_a = SUM_W'(goal_r);
          operand_b = SUM_W'(i_target);
          invert_b  = 1'b1;
          carry_in  = 1'b1;
        end
      end
      step_r[STEP_SLEW_TEST]: begin
        operand_a = SUM_W'($signed(acc_r[ERROR_W-1:0]));
        operand_b = SUM_W'({1'b0, i_setpoint_slew});
        invert_b  = !acc_r[ERROR_W-1];
      end
      step_r[STEP_SLEW]: begin
        operand_a = SUM_W'(i_target);
        operand_b = SUM_W'({1'b0, i_setpoint_slew});
        invert_b  = diff_negative_r;
        carry_in  = diff_negative_r;
      end
      step_r[STEP_ERROR]: begin
        operand_a = SUM_W'(target_r);
        operand_b = SUM_W'(measure_r);
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_MAGNITUDE]: begin
        operand_b = SUM_W'(error_r);
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_STEP_TEST], step_r[STEP_LOCK_TEST], step_r[STEP_UNLOCK_TEST]: begin
        operand_a = SUM_W'({1'b0, threshold});
        operand_b = SUM_W'({1'b0, goal_r});
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_RANGE_TEST]: begin
        operand_a = SUM_W'({1'b0, goal_r});
        operand_b = SUM_W'(second_scaled);
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_INTEG]: begin
        operand_a = SUM_W'(i_integ);
        operand_b = shifted_r;
      end
      step_r[STEP_INTEG_LIMIT]: begin
        operand_b = SUM_W'({1'b0, i_int_limit, 16'h0});
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_SUM]: begin
        operand_a = SUM_W'(measure_r);
        operand_b = SUM_W'($signed(integ_r[INTEG_W-1:INTEG_FRAC_W]));
      end
      step_r[STEP_OUT_LIMIT]: begin
        operand_b = SUM_W'({1'b0, i_out_limit});
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_AVERAGE_DIFF]: begin
        operand_a = SUM_W'($signed({out_r, 16'h0}));
        operand_b = SUM_W'(i_average);
        invert_b  = 1'b1;
        carry_in  = 1'b1;
      end
      step_r[STEP_AVERAGE]: begin
        operand_a = SUM_W'(i_average);
        operand_b = shifted_r;
      end
      default: ;
    endcase
  end

  // Add with the carry in below the lowest bit, so that every step uses one carry chain
  assign sum_carry = {operand_a, 1'b1} + {invert_b ? ~operand_b : operand_b, carry_in};
  assign sum = sum_carry[SUM_W:1];

  // Share one multiplier between the proportional and integral gains
  // The gain choice is registered from the step before, so that it leaves a flop of its own rather
  // than the heavily loaded step bit. Only steps 7 and 8 use the product.
  always_ff @(posedge i_clk) begin
    gain_kp_r <= step_r[STEP_MAGNITUDE];
  end

  assign mult_valid = step_r[STEP_STEP_TEST] || step_r[STEP_LOCK_TEST];
  assign mult_gain  = gain_kp_r ? i_kp_mant : i_ki_mant;

  mrl_tts_servo_mult u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mult_valid),
      .i_gain   (mult_gain),
      .i_value  (error_sat_r),
      .o_valid  (product_valid),
      .o_product(product)
  );

  // Shift a product or the average step
  always_comb begin
    if (step_r[STEP_UNLOCK_TEST]) begin
      shift_in = SUM_W'(product);
      shift_amount = i_kp_shift;
    end else if (step_r[STEP_RANGE_TEST]) begin
      shift_in = SUM_W'(product);
      shift_amount = i_ki_shift;
    end else begin
      shift_in = acc_r;
      shift_amount = GAIN_SHIFT_W'(i_average_shift);
    end
  end

  assign shift_out = shift_in >>> shift_amount;

  // Compare the integrator and the output with their limits
  assign integ_whole = acc_r[SUM_W-1:INTEG_FRAC_W];
  assign integ_over_test = (SUM_W - INTEG_FRAC_W + 1)'($signed({1'b0, i_int_limit})) - integ_whole;
  assign integ_under_test = integ_whole + (SUM_W - INTEG_FRAC_W + 1)'($signed({1'b0, i_int_limit}));
  assign integ_over = integ_over_test[SUM_W-INTEG_FRAC_W];
  assign integ_under = integ_under_test[SUM_W-INTEG_FRAC_W];
  assign out_over_test = (SUM_W + 1)'($signed({1'b0, i_out_limit})) - acc_r;
  assign out_under_test = acc_r + (SUM_W + 1)'($signed({1'b0, i_out_limit}));
  assign out_over = out_over_test[SUM_W];
  assign out_under = out_under_test[SUM_W];

  // Load the scratch and result registers of each step
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      source_r  <= i_source;
      align_r   <= i_align;
      measure_r <= i_measure;
    end
    unique0 case (1'b1)
      step_r[STEP_GOAL]: begin
        acc_r <= sum;
        goal_r <= sum[ERROR_W-1:0];
        pulse_late_r <= !sum[SUM_W-1];
        if (source_r == SOURCE_FIRMWARE) begin
          error_r <= measure_r;
        end
      end
      step_r[STEP_DIFF]: begin
        acc_r <= sum;
        if (is_pulse) begin
          error_r <= sum[ERROR_W-1:0];
        end
        if (align_r) begin
          cycles_r <= sum[REG_DATA_W-1:0];
        end
      end
      step_r[STEP_SLEW_TEST]: begin
        diff_negative_r <= acc_r[ERROR_W-1];
        within_r <= i_setpoint_slew == '0 || (sum[SUM_W-1] != acc_r[ERROR_W-1]);
      end
      step_r[STEP_SLEW]: begin
        if (align_r) begin
          target_r <= measure_r;
        end else if (within_r) begin
          target_r <= goal_r;
        end else begin
          target_r <= sum[UNWRAP_W-1:0];
        end
      end
      step_r[STEP_ERROR]: begin
        if (is_dmtd) begin
          error_r <= sum[ERROR_W-1:0];
        end
      end
      step_r[STEP_MAGNITUDE]: begin
        goal_r <= error_r[ERROR_W-1] ? sum[ERROR_W-1:0] : error_r;
        if (error_r > ERROR_W'(SAT_MAX)) begin
          error_sat_r <= SAT_MAX;
        end else if (error_r < ERROR_W'(SAT_MIN)) begin
          error_sat_r <= SAT_MIN;
        end else begin
          error_sat_r <= error_r[OUT_W-1:0];
        end
      end
      step_r[STEP_STEP_TEST]:     step_over_r <= sum[SUM_W-1];
      step_r[STEP_LOCK_TEST]:     lock_in_r <= !sum[SUM_W-1];
      step_r[STEP_UNLOCK_TEST]: begin
        unlock_r  <= sum[SUM_W-1];
        measure_r <= shift_out[ERROR_W-1:0];
      end
      step_r[STEP_RANGE_TEST]: begin
        step_in_range_r <= sum[SUM_W-1];
        shifted_r <= shift_out;
      end
      step_r[STEP_INTEG]:         acc_r <= sum;
      step_r[STEP_INTEG_LIMIT]: begin
        if (integ_over) begin
          integ_r <= {1'b0, i_int_limit, 16'h0};
        end else if (integ_under) begin
          integ_r <= sum[INTEG_W-1:0];
        end else begin
          integ_r <= acc_r[INTEG_W-1:0];
        end
      end
      step_r[STEP_SUM]:           acc_r <= sum;
      step_r[STEP_OUT_LIMIT]: begin
        out_clamped_r <= out_over || out_under;
        if (out_over) begin
          out_r <= {1'b0, i_out_limit};
        end else if (out_under) begin
          out_r <= sum[OUT_W-1:0];
        end else begin
          out_r <= acc_r[OUT_W-1:0];
        end
      end
      step_r[STEP_AVERAGE_DIFF]:  acc_r <= sum;
      step_r[STEP_AVERAGE_SHIFT]: shifted_r <= shift_out;
      step_r[STEP_AVERAGE]:       acc_r <= sum;
      default:                    ;
    endcase
  end

  assign o_error = error_r;
  assign o_error_sat = error_sat_r;
  assign o_magnitude = goal_r;
  assign o_target = target_r;
  assign o_cycles = cycles_r;
  assign o_integ = integ_r;
  assign o_out = out_r;
  assign o_out_clamped = out_clamped_r;
  assign o_average = acc_r[INTEG_W-1:0];
  assign o_step_over = step_over_r;
  assign o_step_in_range = step_in_range_r;
  assign o_lock_in = lock_in_r;
  assign o_unlock = unlock_r;

`ifndef SYNTHESIS
  // Limits seen by the clamp steps
  logic signed [OUT_W-1:0] integ_result;
  logic signed [OUT_W-1:0] integ_bound;
  logic signed [OUT_W-1:0] out_bound;
  logic        [  STEPS:1] step_next;

  assign integ_result = integ_r[INTEG_W-1:INTEG_FRAC_W];

  always_ff @(posedge i_clk) begin
    integ_bound <= $signed({1'b0, i_int_limit});
    out_bound   <= $signed({1'b0, i_out_limit});
    step_next   <= step_r << 1;
  end

  // Sequencer
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(step_r));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_step_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && !o_done && !i_cancel |=> step_r == step_next);

  a_magnitude :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_magnitude == (o_error < 0 ? -o_error : o_error));

  a_gain_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mult_valid |-> gain_kp_r == step_r[STEP_STEP_TEST]);

  a_product_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[STEP_UNLOCK_TEST] || step_r[STEP_RANGE_TEST] |-> product_valid);

  // Clamped results
  a_integ_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[STEP_SUM] |-> integ_result <= integ_bound && integ_result >= -integ_bound);

  a_out_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[STEP_AVERAGE_DIFF] |-> out_r <= out_bound && out_r >= -out_bound);
`endif

endmodule
