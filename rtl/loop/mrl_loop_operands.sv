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

  // Data-wiped pair sums for the power ratio
  logic signed [LOOP_MUL_W-1:0] nb_i_sum;
  logic signed [LOOP_MUL_W-1:0] nb_q_sum;
  assign nb_i_sum = (i_i1 < 0 ? -LOOP_MUL_W'(i_i1) : LOOP_MUL_W'(i_i1))
                  + (i_i2 < 0 ? -LOOP_MUL_W'(i_i2) : LOOP_MUL_W'(i_i2));
  assign nb_q_sum = (i_i1 < 0 ? -LOOP_MUL_W'(i_q1) : LOOP_MUL_W'(i_q1))
                  + (i_i2 < 0 ? -LOOP_MUL_W'(i_q2) : LOOP_MUL_W'(i_q2));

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
            o_mul_a   = nb_i_sum;
            o_mul_b   = nb_i_sum;
          end
          3'd1: begin
            o_mul_tag = P_NB_Q;
            o_mul_a   = nb_q_sum;
            o_mul_b   = nb_q_sum;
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

    // Products of the filter, taken as they arrive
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
  always_comb begin
    o_cordic_start = 1'b0;
    o_cordic_x = '0;
    o_cordic_y = '0;
    if (i_step == S_NORMALIZE) begin
      o_cordic_start = 1'b1;
      o_cordic_x = i_dump.ip < 0 ? -CORDIC_W'(i_dump.ip) : CORDIC_W'(i_dump.ip);
      o_cordic_y = i_dump.ip < 0 ? -CORDIC_W'(i_dump.qp) : CORDIC_W'(i_dump.qp);
    end else if (i_cordic_done && i_cordic_phase == 2'd0) begin
      o_cordic_start = 1'b1;
      o_cordic_x = i_dump.ie < 0 ? -CORDIC_W'(i_dump.ie) : CORDIC_W'(i_dump.ie);
      o_cordic_y = i_dump.ie < 0 ? -CORDIC_W'(i_dump.qe) : CORDIC_W'(i_dump.qe);
    end else if (i_cordic_done && i_cordic_phase == 2'd1) begin
      o_cordic_start = 1'b1;
      o_cordic_x = i_dump.il < 0 ? -CORDIC_W'(i_dump.il) : CORDIC_W'(i_dump.il);
      o_cordic_y = i_dump.il < 0 ? -CORDIC_W'(i_dump.ql) : CORDIC_W'(i_dump.ql);
    end
  end

  // Divider operands
  always_comb begin
    o_div_start = 1'b0;
    o_div_dividend = '0;
    o_div_divisor = '0;
    case (i_step)
      S_DIV_LOCK: begin
        o_div_start = !i_div_started;
        o_div_dividend = DIV_W'(i_lock_num < 0 ? -i_lock_num : i_lock_num);
        o_div_divisor = i_power;
      end
      S_DIV_FLL: begin
        o_div_start = !i_div_started;
        o_div_dividend = DIV_W'(i_fll_num < 0 ? -i_fll_num : i_fll_num);
        o_div_divisor = i_power;
      end
      S_DIV_CN0: begin
        o_div_start = !i_div_started;
        o_div_dividend = i_nbp;
        o_div_divisor = i_wbp;
      end
      S_DIV_DLL: begin
        o_div_start = !i_div_started;
        o_div_dividend = DIV_W'(i_dll_num < 0 ? -i_dll_num : i_dll_num);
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
