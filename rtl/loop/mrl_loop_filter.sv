// Loop filter accumulator

module mrl_loop_filter
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_loop_math_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  loop_step_e                         i_step,
    input  logic          [ FILTER_TICK_W-1:0] i_tick,
    input  logic          [     DUMP_MS_W-1:0] i_length,
    /* verilator lint_off UNUSEDSIGNAL */
    input  loop_profile_t                      i_profile,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed   [LOOP_PRODUCT_W-1:0] i_product,
    input  logic signed   [       INTEG_W-1:0] i_w1,
    input  logic signed   [       INTEG_W-1:0] i_w2,
    input  logic signed   [       INTEG_W-1:0] i_v,
    input  logic          [         NCO_W-1:0] i_init_code,
    output logic                               o_mul_valid,
    output loop_stream_e                       o_mul_op,
    output logic                               o_last,
    output logic signed   [       INTEG_W-1:0] o_wide,
    output logic                               o_w1_write,
    output logic                               o_w2_write,
    output logic                               o_v_write,
    output logic signed   [         NCO_W-1:0] o_carrier,
    output logic                               o_carrier_write,
    output logic          [         NCO_W-1:0] o_code,
    output logic                               o_code_write
);

  localparam int TERM_W = LOOP_PRODUCT_W + 32;
  localparam logic signed [WIDE_W-1:0] NOMINAL_STEP = WIDE_W'($signed({1'b0, CODE_STEP_NOMINAL}));

  // Number the starting-rate ticks
  localparam logic [FILTER_TICK_W-1:0] INIT_AID_HIGH = 6'd2;
  localparam logic [FILTER_TICK_W-1:0] INIT_AID_LOW = 6'd3;
  localparam logic [FILTER_TICK_W-1:0] INIT_AID = 6'd4;
  localparam logic [FILTER_TICK_W-1:0] INIT_CODE = 6'd5;
  localparam logic [FILTER_TICK_W-1:0] INIT_LAST = 6'd6;

  // Number the filter ticks
  localparam logic [FILTER_TICK_W-1:0] RATE_TERM_P = 6'd2;
  localparam logic [FILTER_TICK_W-1:0] RATE_TERM_F = 6'd3;
  localparam logic [FILTER_TICK_W-1:0] RATE_ADD = 6'd9;
  localparam logic [FILTER_TICK_W-1:0] RATE_WRITE = 6'd10;
  localparam logic [FILTER_TICK_W-1:0] FREQ_TERM_F = 6'd11;
  localparam logic [FILTER_TICK_W-1:0] FREQ_RATE = 6'd12;
  localparam logic [FILTER_TICK_W-1:0] FREQ_ADD = 6'd18;
  localparam logic [FILTER_TICK_W-1:0] FREQ_WRITE = 6'd19;
  localparam logic [FILTER_TICK_W-1:0] CODE_ADD = 6'd25;
  localparam logic [FILTER_TICK_W-1:0] CODE_WRITE = 6'd26;
  localparam logic [FILTER_TICK_W-1:0] CARRIER_TERM = 6'd27;
  localparam logic [FILTER_TICK_W-1:0] CARRIER_WRITE = 6'd28;
  localparam logic [FILTER_TICK_W-1:0] AID_HIGH = 6'd31;
  localparam logic [FILTER_TICK_W-1:0] AID_LOW = 6'd32;
  localparam logic [FILTER_TICK_W-1:0] AID_NOMINAL = 6'd33;
  localparam logic [FILTER_TICK_W-1:0] STEP_INTEG = 6'd34;
  localparam logic [FILTER_TICK_W-1:0] STEP_TERM = 6'd35;
  localparam logic [FILTER_TICK_W-1:0] STEP_WRITE = 6'd36;

  // A product is issued two ticks before the tick that adds it
  localparam logic [FILTER_TICK_W-1:0] MUL_LATENCY = 6'd2;

  logic signed [WIDE_W-1:0] acc_r;
  logic signed [WIDE_W-1:0] y_r;

  // Find the product that arrives at a tick
  function automatic logic [4:0] stream_at(loop_step_e step, logic [FILTER_TICK_W-1:0] tick);
    if (step == S_INIT) begin
      case (tick)
        INIT_AID_HIGH: return {1'b1, M_INIT_HIGH};
        INIT_AID_LOW: return {1'b1, M_INIT_LOW};
        default: return '0;
      endcase
    end
    if (step == S_FILTER) begin
      case (tick)
        RATE_TERM_P: return {1'b1, M_KP2};
        RATE_TERM_F: return {1'b1, M_KF2};
        RATE_WRITE: return {1'b1, M_KP1};
        FREQ_TERM_F: return {1'b1, M_KF1};
        FREQ_WRITE: return {1'b1, M_KD1};
        CARRIER_TERM: return {1'b1, M_KP0};
        AID_HIGH: return {1'b1, M_AID_HIGH};
        AID_LOW: return {1'b1, M_AID_LOW};
        STEP_TERM: return {1'b1, M_KD0};
        default: return '0;
      endcase
    end
    return '0;
  endfunction

  // Issue each product ahead of its tick
  logic [4:0] issue;
  logic [4:0] arrival;
  loop_stream_e term_op;
  assign issue = stream_at(i_step, i_tick + MUL_LATENCY);
  assign arrival = stream_at(i_step, i_tick);
  assign term_op = loop_stream_e'(arrival[3:0]);
  assign o_mul_valid = issue[4];
  assign o_mul_op = loop_stream_e'(issue[3:0]);

  // Shift and gate the arriving product
  logic term_on;
  logic [5:0] term_shift;
  logic signed [TERM_W-1:0] term;

  always_comb begin
    term_on = 1'b1;
    term_shift = 6'd0;
    case (term_op)
      M_KP0: term_shift = 6'd32 - 6'(i_profile.pll_c0.shift);
      M_KP1: begin
        term_shift = 6'd32 - 6'(i_profile.pll_c1.shift);
        term_on = i_profile.pll_order >= 2'd2;
      end
      M_KP2: begin
        term_shift = 6'd32 - 6'(i_profile.pll_c2.shift);
        term_on = i_profile.pll_order == 2'd3;
      end
      M_KF1: begin
        term_shift = 6'd32 - 6'(i_profile.fll_c1.shift);
        term_on = i_profile.fll_order >= 2'd1;
      end
      M_KF2: begin
        term_shift = 6'd32 - 6'(i_profile.fll_c2.shift);
        term_on = i_profile.fll_order == 2'd2;
      end
      M_KD0: term_shift = 6'd32 - 6'(i_profile.dll_c0.shift);
      M_KD1: begin
        term_shift = 6'd32 - 6'(i_profile.dll_c1.shift);
        term_on = i_profile.dll_order == 2'd2;
      end
      M_AID_HIGH, M_INIT_HIGH: term_shift = 6'd16;
      default: ;
    endcase
  end

  assign term = (term_on ? TERM_W'(i_product) : '0) <<< term_shift;

  // Decode the tick into accumulator operations
  filter_a_e a_select;
  filter_b_e b_select;
  logic b_high;
  logic [2:0] length_bit;
  logic to_acc;
  logic to_y;
  logic wide_shift;
  logic rate_clear;

  always_comb begin
    a_select = A_ZERO;
    b_select = B_TERM;
    b_high = 1'b0;
    length_bit = 3'd0;
    to_acc = 1'b0;
    to_y = 1'b0;
    wide_shift = 1'b0;
    rate_clear = 1'b0;
    o_w1_write = 1'b0;
    o_w2_write = 1'b0;
    o_v_write = 1'b0;
    o_carrier_write = 1'b0;
    o_code_write = 1'b0;
    o_last = 1'b0;
    if (i_step == S_INIT) begin
      case (i_tick)
        INIT_AID_HIGH: begin
          b_select = B_TERM;
          to_acc   = 1'b1;
        end
        INIT_AID_LOW: begin
          a_select = A_ACC;
          b_select = B_TERM;
          to_acc   = 1'b1;
        end
        // Subtract as init_code + ~(aid + nominal - 1), so the adder needs no carry input
        INIT_AID: begin
          a_select = A_AID;
          b_select = B_NOMINAL_LESS;
          to_acc   = 1'b1;
        end
        INIT_CODE: begin
          a_select = A_INVERT;
          b_select = B_INIT_CODE;
          to_acc   = 1'b1;
        end
        INIT_LAST: begin
          wide_shift = 1'b1;
          o_v_write = 1'b1;
          o_last = 1'b1;
        end
        default: ;
      endcase
    end else if (i_step == S_FILTER) begin
      case (i_tick)
        // Step the rate integrator
        RATE_TERM_P: begin
          b_select = B_TERM;
          to_y = 1'b1;
        end
        RATE_TERM_F: begin
          a_select = A_Y;
          b_select = B_TERM;
          to_y = 1'b1;
        end
        RATE_ADD: begin
          a_select = A_ACC;
          b_select = B_W2;
          to_acc   = 1'b1;
        end
        RATE_WRITE: begin
          rate_clear = !(i_profile.pll_order == 2'd3 || i_profile.fll_order == 2'd2);
          o_w2_write = 1'b1;
          b_select = B_TERM;
          to_y = 1'b1;
        end

        // Step the frequency integrator
        FREQ_TERM_F: begin
          a_select = A_Y;
          b_select = B_TERM;
          to_y = 1'b1;
        end
        FREQ_RATE: begin
          a_select = A_Y;
          b_select = B_W2;
          to_y = 1'b1;
        end
        FREQ_ADD: begin
          a_select = A_ACC;
          b_select = B_W1;
          to_acc   = 1'b1;
        end
        FREQ_WRITE: begin
          o_w1_write = 1'b1;
          b_select = B_TERM;
          to_y = 1'b1;
        end

        // Step the code integrator and the carrier
        CODE_ADD: begin
          a_select = A_ACC;
          b_select = B_V;
          to_acc   = 1'b1;
        end
        CODE_WRITE: begin
          o_v_write = 1'b1;
          b_select = B_W1;
          b_high = 1'b1;
          to_acc = 1'b1;
        end
        CARRIER_TERM: begin
          a_select = A_ACC;
          b_select = B_TERM;
          b_high   = 1'b1;
          to_acc   = 1'b1;
        end
        CARRIER_WRITE: o_carrier_write = 1'b1;

        // Aid the code step
        AID_HIGH: begin
          b_select = B_TERM;
          to_acc   = 1'b1;
        end
        AID_LOW: begin
          a_select = A_ACC;
          b_select = B_TERM;
          to_acc   = 1'b1;
        end
        AID_NOMINAL: begin
          a_select = A_AID;
          b_select = B_NOMINAL;
          to_acc   = 1'b1;
        end
        STEP_INTEG: begin
          a_select = A_ACC;
          b_select = B_V;
          b_high   = 1'b1;
          to_acc   = 1'b1;
        end
        STEP_TERM: begin
          a_select = A_ACC;
          b_select = B_TERM;
          b_high   = 1'b1;
          to_acc   = 1'b1;
        end
        STEP_WRITE: begin
          o_code_write = 1'b1;
          o_last = 1'b1;
        end

        // Multiply y by the dump length, high bit first
        6'd4, 6'd13, 6'd20: begin
          b_select = B_Y_BIT;
          length_bit = 3'd4;
          to_acc = 1'b1;
        end
        6'd5, 6'd14, 6'd21: begin
          a_select = A_DOUBLE;
          b_select = B_Y_BIT;
          length_bit = 3'd3;
          to_acc = 1'b1;
        end
        6'd6, 6'd15, 6'd22: begin
          a_select = A_DOUBLE;
          b_select = B_Y_BIT;
          length_bit = 3'd2;
          to_acc = 1'b1;
        end
        6'd7, 6'd16, 6'd23: begin
          a_select = A_DOUBLE;
          b_select = B_Y_BIT;
          length_bit = 3'd1;
          to_acc = 1'b1;
        end
        6'd8, 6'd17, 6'd24: begin
          a_select = A_DOUBLE;
          b_select = B_Y_BIT;
          length_bit = 3'd0;
          to_acc = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Select the operands
  logic signed [WIDE_W-1:0] a_value;
  logic signed [WIDE_W-1:0] b_value;
  logic signed [WIDE_W-1:0] b_full;
  logic signed [WIDE_W-1:0] sum;

  always_comb begin
    case (a_select)
      A_ACC: a_value = acc_r;
      A_DOUBLE: a_value = acc_r <<< 1;
      A_Y: a_value = y_r;
      A_AID: a_value = acc_r >>> AID_SHIFT;
      A_INVERT: a_value = ~acc_r;
      default: a_value = '0;
    endcase
  end

  always_comb begin
    case (b_select)
      B_Y_BIT: b_full = i_length[length_bit] ? y_r : '0;
      B_W1: b_full = WIDE_W'(i_w1);
      B_W2: b_full = WIDE_W'(i_w2);
      B_V: b_full = WIDE_W'(i_v);
      B_NOMINAL: b_full = NOMINAL_STEP;
      B_NOMINAL_LESS: b_full = NOMINAL_STEP - 1'b1;
      B_INIT_CODE: b_full = WIDE_W'($signed({1'b0, i_init_code}));
      default: b_full = WIDE_W'(term);
    endcase
  end

  assign b_value = b_high ? b_full >>> 32 : b_full;
  assign sum = a_value + b_value;

  // Register the sum
  always_ff @(posedge i_clk) begin
    if (to_acc) begin
      acc_r <= sum;
    end
    if (to_y) begin
      y_r <= sum;
    end
  end

  // Clamp the results
  assign o_wide = rate_clear ? '0 : sat64(wide_shift ? acc_r <<< 32 : acc_r);
  assign o_carrier = sat32(acc_r);
  assign o_code = satu32(acc_r);

`ifndef SYNTHESIS
  // Check the program
  a_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(to_acc && to_y));
  a_term_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mul_valid |-> ##2 arrival[4]);
`endif

endmodule
