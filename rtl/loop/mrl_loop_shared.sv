// Loop engine shared units

module mrl_loop_shared
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_loop_math_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  loop_step_e                         i_step,
    input  logic          [               2:0] i_issue,
    input  logic                               i_stream_valid,
    input  loop_stream_e                       i_stream_op,
    input  dump_t                              i_dump,
    input  loop_profile_t                      i_profile,
    input  logic signed   [         NCO_W-1:0] i_init_carrier,
    input  logic signed   [         NCO_W-1:0] i_carrier_step,
    input  logic signed   [        NORM_W-1:0] i_i1,
    input  logic signed   [        NORM_W-1:0] i_q1,
    input  logic signed   [        NORM_W-1:0] i_i2,
    input  logic signed   [        NORM_W-1:0] i_q2,
    input  logic signed   [    LOOP_MUL_W-1:0] i_dll_ratio,
    input  logic signed   [    LOOP_MUL_W-1:0] i_fll_ratio,
    input  logic signed   [    LOOP_MUL_W-1:0] i_ep,
    input  logic signed   [   THRESHOLD_W-1:0] i_lock_threshold,
    input  logic          [   THRESHOLD_W-1:0] i_cn0_threshold,
    input  logic          [      WINDOW_W-1:0] i_lock_window,
    input  logic          [      WINDOW_W-1:0] i_cn0_window,
    input  logic                               i_div_started,
    output loop_product_e                      o_mul_tag,
    output logic                               o_mul_busy,
    output logic                               o_mul_valid,
    output logic signed   [LOOP_PRODUCT_W-1:0] o_product,
    output logic                               o_div_done,
    output logic          [    QUOTIENT_W-1:0] o_quotient,
    output logic signed   [    LOOP_MUL_W-1:0] o_signed_quotient,
    output logic                               o_cordic_done,
    output logic signed   [       ANGLE_W-1:0] o_angle,
    output logic signed   [    LOCK_SUM_W-1:0] o_lock_limit,
    output logic          [    LOCK_SUM_W-1:0] o_cn0_limit
);

  logic [DIV_W-1:0] power_r;
  logic signed [DIV_W:0] lock_num_r;
  logic signed [DIV_W:0] fll_num_r;
  logic [DIV_W-1:0] nbp_r;
  logic [DIV_W-1:0] wbp_r;
  logic dot_negative_r;
  logic signed [LOCK_SUM_W-1:0] lock_limit_r;
  logic [LOCK_SUM_W-1:0] cn0_limit_r;
  logic signed [LOOP_MUL_W-1:0] ef_r;
  logic signed [LOOP_MUL_W-1:0] ec_r;

  logic [1:0] cordic_phase_r;
  logic cordic_all_done_r;
  logic signed [ANGLE_W-1:0] angle_p_r;
  logic signed [CORDIC_W-1:0] magnitude_e_r;
  logic signed [CORDIC_W-1:0] magnitude_l_r;

  // Shared multiplier
  logic mul_valid;
  loop_product_e mul_tag;
  logic signed [LOOP_MUL_W-1:0] mul_a;
  logic signed [LOOP_MUL_W-1:0] mul_b;
  logic mul_busy;
  logic mul_out_valid;
  logic [LOOP_TAG_W-1:0] mul_out_tag;
  logic signed [LOOP_PRODUCT_W-1:0] mul_product;

  mrl_loop_mult #(
      .WIDTH(LOOP_MUL_W),
      .TAG_W(LOOP_TAG_W)
  ) u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_tag    (mul_tag),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_valid  (mul_out_valid),
      .o_tag    (mul_out_tag),
      .o_product(mul_product)
  );

  // Shared CORDIC
  logic cordic_start;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic cordic_busy;
  logic cordic_done;
  logic signed [CORDIC_W-1:0] cordic_magnitude;
  logic signed [ANGLE_W-1:0] cordic_angle;

  mrl_cordic #(
      .ITERATIONS(CORDIC_ITERATIONS),
      .WIDTH     (CORDIC_W),
      .ANGLE_W   (ANGLE_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (cordic_start),
      .i_x        (cordic_x),
      .i_y        (cordic_y),
      .o_busy     (cordic_busy),
      .o_done     (cordic_done),
      .o_magnitude(cordic_magnitude),
      .o_angle    (cordic_angle)
  );

  // Shared divider
  logic div_start;
  logic [DIV_W-1:0] div_dividend;
  logic [DIV_W-1:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic [QUOTIENT_W-1:0] div_quotient;

  mrl_divider #(
      .WIDTH     (DIV_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_start),
      .i_dividend(div_dividend),
      .i_divisor (div_divisor),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_quotient(div_quotient)
  );

  // Sum each product into its destination as it arrives
  logic signed [DIV_W:0] arrival;
  logic signed [DIV_W:0] arrival_base;
  logic signed [DIV_W:0] arrival_sum;
  assign arrival = (DIV_W + 1)'(mul_product);

  always_comb begin
    case (mul_out_tag)
      P_Q2_SQ, P_I1_SQ: arrival_base = (DIV_W + 1)'(power_r);
      P_CROSS_B: arrival_base = fll_num_r;
      P_Q1_SQ: arrival_base = (DIV_W + 1)'(wbp_r);
      default: arrival_base = (DIV_W + 1)'($signed(nbp_r));
    endcase
  end

  assign arrival_sum = arrival_base + arrival;

  // Magnitudes for the code discriminator
  logic signed [CORDIC_W:0] dll_num;
  logic [DIV_W-1:0] dll_den;
  assign dll_num = (CORDIC_W + 1)'(magnitude_e_r) - (CORDIC_W + 1)'(magnitude_l_r);
  assign dll_den = DIV_W'(magnitude_e_r) + DIV_W'(magnitude_l_r);

  // Sign each ratio, with the data bit wiped from the frequency error
  logic quotient_negative;

  always_comb begin
    case (i_step)
      S_DIV_FLL: quotient_negative = (fll_num_r < 0) != dot_negative_r;
      S_DIV_DLL: quotient_negative = dll_num < 0;
      default:   quotient_negative = lock_num_r < 0;
    endcase
  end

  assign o_signed_quotient = quotient_negative ? -LOOP_MUL_W'(div_quotient)
                                               : LOOP_MUL_W'(div_quotient);

  // Operands of the shared units
  mrl_loop_operands u_operands (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_step          (i_step),
      .i_issue         (i_issue),
      .i_stream_valid  (i_stream_valid),
      .i_stream_op     (i_stream_op),
      .i_dump          (i_dump),
      .i_profile       (i_profile),
      .i_init_carrier  (i_init_carrier),
      .i_carrier_step  (i_carrier_step),
      .i_i1            (i_i1),
      .i_q1            (i_q1),
      .i_i2            (i_i2),
      .i_q2            (i_q2),
      .i_dll_ratio     (i_dll_ratio),
      .i_fll_ratio     (i_fll_ratio),
      .i_ep            (i_ep),
      .i_ef            (ef_r),
      .i_ec            (ec_r),
      .i_lock_threshold(i_lock_threshold),
      .i_cn0_threshold (i_cn0_threshold),
      .i_lock_window   (i_lock_window),
      .i_cn0_window    (i_cn0_window),
      .i_cordic_done   (cordic_done),
      .i_cordic_phase  (cordic_phase_r),
      .i_div_started   (i_div_started),
      .i_power         (power_r),
      .i_lock_num      (lock_num_r),
      .i_fll_num       (fll_num_r),
      .i_nbp           (nbp_r),
      .i_wbp           (wbp_r),
      .i_dll_num       (dll_num),
      .i_dll_den       (dll_den),
      .o_mul_valid     (mul_valid),
      .o_mul_tag       (mul_tag),
      .o_mul_a         (mul_a),
      .o_mul_b         (mul_b),
      .o_cordic_start  (cordic_start),
      .o_cordic_x      (cordic_x),
      .o_cordic_y      (cordic_y),
      .o_div_start     (div_start),
      .o_div_dividend  (div_dividend),
      .o_div_divisor   (div_divisor)
  );

  // Store each product where it goes
  always_ff @(posedge i_clk) begin
    if (mul_out_valid) begin
      case (mul_out_tag)
        P_I2_SQ: power_r <= DIV_W'(arrival);
        P_Q2_SQ: power_r <= DIV_W'(arrival_sum);
        P_LOCK_NUM: lock_num_r <= arrival;
        P_CROSS_A: fll_num_r <= arrival;
        P_CROSS_B: fll_num_r <= arrival_sum;
        P_DOT_A: nbp_r <= DIV_W'(arrival);
        P_DOT_B: dot_negative_r <= arrival_sum < 0;
        P_I1_SQ: wbp_r <= DIV_W'(arrival_sum);
        P_Q1_SQ: wbp_r <= DIV_W'(arrival_sum);
        P_NB_I: nbp_r <= DIV_W'(arrival);
        P_NB_Q: nbp_r <= DIV_W'(arrival_sum);
        P_EC: ec_r <= LOOP_MUL_W'(mul_product >>> QUOTIENT_FRAC_W);
        P_EF: ef_r <= LOOP_MUL_W'(mul_product >>> 16);
        P_LOCK_THR: lock_limit_r <= LOCK_SUM_W'(mul_product);
        P_CN0_THR: cn0_limit_r <= LOCK_SUM_W'(mul_product);
        default: ;
      endcase
    end
  end

  // CORDIC results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cordic_phase_r <= '0;
      cordic_all_done_r <= 1'b0;
    end else if (i_step == S_NORMALIZE) begin
      cordic_phase_r <= '0;
      cordic_all_done_r <= 1'b0;
    end else if (cordic_done) begin
      case (cordic_phase_r)
        2'd0: angle_p_r <= cordic_angle;
        2'd1: magnitude_e_r <= cordic_magnitude;
        default: begin
          magnitude_l_r <= cordic_magnitude;
          cordic_all_done_r <= 1'b1;
        end
      endcase
      cordic_phase_r <= cordic_phase_r + 1'b1;
    end
  end

  assign o_mul_tag = mul_tag;
  assign o_mul_busy = mul_busy;
  assign o_mul_valid = mul_out_valid;
  assign o_product = mul_product;
  assign o_div_done = div_done;
  assign o_quotient = div_quotient;
  assign o_cordic_done = cordic_all_done_r;
  assign o_angle = angle_p_r;
  assign o_lock_limit = lock_limit_r;
  assign o_cn0_limit = cn0_limit_r;

`ifndef SYNTHESIS
  // Shared unit checks
  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);
  a_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_start |-> !cordic_busy);
`endif

endmodule
