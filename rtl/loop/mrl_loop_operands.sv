// Loop engine operand select

module mrl_loop_operands
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_loop_math_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  loop_step_e                      i_step,
    input  logic          [            2:0] i_issue,
    input  logic                            i_stream_valid,
    input  loop_stream_e                    i_stream_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dump_t                           i_dump,
    input  loop_profile_t                   i_profile,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed   [      NCO_W-1:0] i_init_carrier,
    input  logic signed   [      NCO_W-1:0] i_carrier_step,
    input  logic signed   [     NORM_W-1:0] i_i1,
    input  logic signed   [     NORM_W-1:0] i_q1,
    input  logic signed   [     NORM_W-1:0] i_i2,
    input  logic signed   [     NORM_W-1:0] i_q2,
    input  logic signed   [ LOOP_MUL_W-1:0] i_dll_ratio,
    input  logic signed   [ LOOP_MUL_W-1:0] i_fll_ratio,
    input  logic signed   [ LOOP_MUL_W-1:0] i_ep,
    input  logic signed   [ LOOP_MUL_W-1:0] i_ef,
    input  logic signed   [ LOOP_MUL_W-1:0] i_ec,
    input  logic signed   [THRESHOLD_W-1:0] i_lock_threshold,
    input  logic          [THRESHOLD_W-1:0] i_cn0_threshold,
    input  logic          [   WINDOW_W-1:0] i_lock_window,
    input  logic          [   WINDOW_W-1:0] i_cn0_window,
    input  logic                            i_cordic_done,
    input  logic          [            1:0] i_cordic_phase,
    input  logic                            i_div_started,
    input  logic          [      DIV_W-1:0] i_power,
    input  logic signed   [        DIV_W:0] i_lock_num,
    input  logic signed   [        DIV_W:0] i_fll_num,
    input  logic          [      DIV_W-1:0] i_nbp,
    input  logic          [      DIV_W-1:0] i_wbp,
    input  logic signed   [     CORDIC_W:0] i_dll_num,
    input  logic          [      DIV_W-1:0] i_dll_den,
    output logic                            o_mul_valid,
    output loop_product_e                   o_mul_tag,
    output logic signed   [ LOOP_MUL_W-1:0] o_mul_a,
    output logic signed   [ LOOP_MUL_W-1:0] o_mul_b,
    output logic                            o_cordic_start,
    output logic signed   [   CORDIC_W-1:0] o_cordic_x,
    output logic signed   [   CORDIC_W-1:0] o_cordic_y,
    output logic                            o_div_start,
    output logic          [      DIV_W-1:0] o_div_dividend,
    output logic          [      DIV_W-1:0] o_div_divisor
);

  // Wipe the data bit from the pair sum of I (first drain cycle) or Q (second)
  logic signed [NORM_W-1:0] nb_first;
  logic signed [NORM_W-1:0] nb_second;
  logic signed [LOOP_MUL_W-1:0] nb_sum;
  assign nb_first = i_issue[0] ? i_q1 : i_i1;
  assign nb_second = i_issue[0] ? i_q2 : i_i2;
  assign nb_sum = (i_i1 < 0 ? -LOOP_MUL_W'(nb_first) : LOOP_MUL_W'(nb_first))
                + (i_i2 < 0 ? -LOOP_MUL_W'(nb_second) : LOOP_MUL_W'(nb_second));

  // Operand select of the multiplier
  always_comb begin
    o_mul_valid = 1'b0;
    o_mul_tag = P_STREAM;
    o_mul_a = '0;
    o_mul_b = '0;
    case (i_step)
      S_POWER_ISSUE: begin
        o_mul_valid = 1'b1;
        case (i_issue)
          3'd0: begin
            o_mul_tag = P_I2_SQ;
            o_mul_a   = LOOP_MUL_W'(i_i2);
            o_mul_b   = LOOP_MUL_W'(i_i2);
          end
          3'd1: begin
            o_mul_tag = P_Q2_SQ;
            o_mul_a   = LOOP_MUL_W'(i_q2);
            o_mul_b   = LOOP_MUL_W'(i_q2);
          end
          3'd2: begin
            o_mul_tag = P_CROSS_A;
            o_mul_a   = LOOP_MUL_W'(i_i1);
            o_mul_b   = LOOP_MUL_W'(i_q2);
          end
          3'd3: begin
            o_mul_tag = P_CROSS_B;
            o_mul_a   = -LOOP_MUL_W'(i_q1);
            o_mul_b   = LOOP_MUL_W'(i_i2);
          end
          3'd4: begin
            o_mul_tag = P_DOT_A;
            o_mul_a   = LOOP_MUL_W'(i_i1);
            o_mul_b   = LOOP_MUL_W'(i_i2);
          end
          3'd5: begin
            o_mul_tag = P_DOT_B;
            o_mul_a   = LOOP_MUL_W'(i_q1);
            o_mul_b   = LOOP_MUL_W'(i_q2);
          end
          3'd6: begin
            o_mul_tag = P_I1_SQ;
            o_mul_a   = LOOP_MUL_W'(i_i1);
            o_mul_b   = LOOP_MUL_W'(i_i1);
          end
          default: begin
            o_mul_tag = P_Q1_SQ;
            o_mul_a   = LOOP_MUL_W'(i_q1);
            o_mul_b   = LOOP_MUL_W'(i_q1);
          end
        endcase
      end
      S_POWER_DRAIN: begin
        o_mul_valid = i_issue < 3'd3;
        case (i_issue)
          3'd0: begin
            o_mul_tag = P_NB_I;
            o_mul_a   = nb_sum;
            o_mul_b   = nb_sum;
          end
          3'd1: begin
            o_mul_tag = P_NB_Q;
            o_mul_a   = nb_sum;
            o_mul_b   = nb_sum;
          end
          default: begin
            o_mul_tag = P_LOCK_NUM;
            o_mul_a   = LOOP_MUL_W'(i_i2) + LOOP_MUL_W'(i_q2);
            o_mul_b   = LOOP_MUL_W'(i_i2) - LOOP_MUL_W'(i_q2);
          end
        endcase
      end
      S_ERROR_ISSUE: begin
        o_mul_valid = 1'b1;
        case (i_issue)
          3'd0: begin
            o_mul_tag = P_EC;
            o_mul_a   = i_dll_ratio;
            o_mul_b   = dll_scale(i_dump.spacing);
          end
          3'd1: begin
            o_mul_tag = P_EF;
            o_mul_a   = i_fll_ratio;
            o_mul_b   = reciprocal(i_dump.length_ms);
          end
          3'd2: begin
            o_mul_tag = P_LOCK_THR;
            o_mul_a   = LOOP_MUL_W'(i_lock_threshold);
            o_mul_b   = LOOP_MUL_W'(i_lock_window);
          end
          default: begin
            o_mul_tag = P_CN0_THR;
            o_mul_a   = $signed({2'b00, i_cn0_threshold});
            o_mul_b   = LOOP_MUL_W'(i_cn0_window);
          end
        endcase
      end
      default: ;
    endcase

    // Issue the filter products
    if (i_stream_valid) begin
      o_mul_valid = 1'b1;
      o_mul_tag   = P_STREAM;
      case (i_stream_op)
        M_KP0: begin
          o_mul_a = $signed({2'b00, i_profile.pll_c0.mant});
          o_mul_b = i_ep;
        end
        M_KP1: begin
          o_mul_a = $signed({2'b00, i_profile.pll_c1.mant});
          o_mul_b = i_ep;
        end
        M_KP2: begin
          o_mul_a = $signed({2'b00, i_profile.pll_c2.mant});
          o_mul_b = i_ep;
        end
        M_KF1: begin
          o_mul_a = $signed({2'b00, i_profile.fll_c1.mant});
          o_mul_b = i_ef;
        end
        M_KF2: begin
          o_mul_a = $signed({2'b00, i_profile.fll_c2.mant});
          o_mul_b = i_ef;
        end
        M_KD0: begin
          o_mul_a = $signed({2'b00, i_profile.dll_c0.mant});
          o_mul_b = i_ec;
        end
        M_KD1: begin
          o_mul_a = $signed({2'b00, i_profile.dll_c1.mant});
          o_mul_b = i_ec;
        end
        M_AID_HIGH: begin
          o_mul_a = LOOP_MUL_W'($signed(i_carrier_step[NCO_W-1:16]));
          o_mul_b = LOOP_MUL_W'(AID_MULT);
        end
        M_AID_LOW: begin
          o_mul_a = $signed({2'b00, i_carrier_step[15:0]});
          o_mul_b = LOOP_MUL_W'(AID_MULT);
        end
        M_INIT_HIGH: begin
          o_mul_a = LOOP_MUL_W'($signed(i_init_carrier[NCO_W-1:16]));
          o_mul_b = LOOP_MUL_W'(AID_MULT);
        end
        default: begin
          o_mul_a = $signed({2'b00, i_init_carrier[15:0]});
          o_mul_b = LOOP_MUL_W'(AID_MULT);
        end
      endcase
    end
  end

  // CORDIC chain: prompt, early, late
  logic signed [ACC_W-1:0] cordic_i;
  logic signed [ACC_W-1:0] cordic_q;

  always_comb begin
    o_cordic_start = 1'b0;
    cordic_i = i_dump.ip;
    cordic_q = i_dump.qp;
    if (i_step == S_NORMALIZE) begin
      o_cordic_start = 1'b1;
    end else if (i_cordic_done && i_cordic_phase == 2'd0) begin
      o_cordic_start = 1'b1;
      cordic_i = i_dump.ie;
      cordic_q = i_dump.qe;
    end else if (i_cordic_done && i_cordic_phase == 2'd1) begin
      o_cordic_start = 1'b1;
      cordic_i = i_dump.il;
      cordic_q = i_dump.ql;
    end
  end

  // Fold the pair into the right half-plane on one pair of negators
  assign o_cordic_x = cordic_i < 0 ? -CORDIC_W'(cordic_i) : CORDIC_W'(cordic_i);
  assign o_cordic_y = cordic_i < 0 ? -CORDIC_W'(cordic_q) : CORDIC_W'(cordic_q);

  // Select the divider operands, with one magnitude for the three signed ratios
  logic signed [DIV_W:0] numerator;
  logic [DIV_W-1:0] magnitude;
  assign magnitude = DIV_W'(numerator < 0 ? -numerator : numerator);

  always_comb begin
    o_div_start = 1'b0;
    numerator = i_lock_num;
    o_div_dividend = magnitude;
    o_div_divisor = i_power;
    case (i_step)
      S_DIV_LOCK: begin
        o_div_start = !i_div_started;
      end
      S_DIV_FLL: begin
        o_div_start = !i_div_started;
        numerator = i_fll_num;
        o_div_dividend = magnitude > i_power ? i_power : magnitude;
      end
      S_DIV_CN0: begin
        o_div_start = !i_div_started;
        o_div_dividend = i_nbp;
        o_div_divisor = i_wbp;
      end
      S_DIV_DLL: begin
        o_div_start = !i_div_started;
        numerator = i_dll_num;
        o_div_divisor = i_dll_den;
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // Operand checks
  a_one_cordic_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cordic_start |-> i_step == S_NORMALIZE || i_cordic_done);
  a_divider_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_div_start |-> i_step inside {S_DIV_LOCK, S_DIV_FLL, S_DIV_CN0, S_DIV_DLL});
  a_multiplier_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mul_valid |-> i_step inside {S_INIT, S_POWER_ISSUE, S_POWER_DRAIN, S_ERROR_ISSUE, S_FILTER});
`endif

endmodule
