// Leak compare of the cross-correlation check

module mrl_acq_leak
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [  MARGIN_W-1:0] i_margin,
    // candidate
    input  logic [   POWER_W-1:0] i_weak,
    input  logic [EXPONENT_W-1:0] i_weak_exponent,
    input  logic [   POWER_W-1:0] i_floor,
    // strong PRN, its scale cell and the predicted level
    input  logic [   POWER_W-1:0] i_strong,
    input  logic [EXPONENT_W-1:0] i_strong_exponent,
    input  logic [   POWER_W-1:0] i_scale,
    input  logic [EXPONENT_W-1:0] i_scale_exponent,
    input  logic [   POWER_W-1:0] i_level,
    input  logic [EXPONENT_W-1:0] i_level_exponent,
    output logic                  o_done,
    output logic                  o_leak
);

  localparam int MANTISSA_W = 16;
  localparam int SCALE_W = 7;
  localparam int PRODUCT_W = 2 * MANTISSA_W;
  localparam int TERM_W = PRODUCT_W + MARGIN_W;
  localparam int WIDE_W = 136;
  localparam int BIT_W = $clog2(WIDE_W);
  localparam int OFFSET_W = BIT_W + 2;
  localparam int COUNT_W = $clog2(MANTISSA_W + 1);

  typedef enum logic [2:0] {
    L_IDLE,
    L_LOAD_A,
    L_LOAD_B,
    L_MULTIPLY,
    L_SERIAL,
    L_DONE
  } state_e;

  // Products in order: weak x scale, strong x level, its margin, scale x floor, its margin
  typedef enum logic [2:0] {
    P_LEFT,
    P_LEAK,
    P_LEAK_MARGIN,
    P_FLOOR,
    P_FLOOR_MARGIN
  } product_e;

  state_e                               state_r;
  product_e                             product_r;
  logic                                 margin_step;
  logic        [           COUNT_W-1:0] count_r;
  logic        [             BIT_W-1:0] bit_r;

  // Operands in mantissa form, the top 16 bits of a power and the count of dropped bits
  logic        [           POWER_W-1:0] norm_input;
  logic        [MANTISSA_W+SCALE_W-1:0] norm;
  logic        [           SCALE_W-1:0] left_exponent_r;
  logic        [           SCALE_W-1:0] leak_exponent_r;
  logic        [           SCALE_W-1:0] floor_exponent_r;

  // Shift-and-add products, summed into the three terms
  logic        [            TERM_W-1:0] multiplicand_r;
  logic        [        MANTISSA_W-1:0] multiplier_r;
  logic        [            TERM_W-1:0] term;
  logic        [            TERM_W-1:0] term_sum;
  logic        [         PRODUCT_W-1:0] left_r;
  logic        [            TERM_W-1:0] leak_r;
  logic        [            TERM_W-1:0] floor_r;

  // Serial add and subtract
  logic signed [          OFFSET_W-1:0] left_offset;
  logic signed [          OFFSET_W-1:0] leak_offset;
  logic signed [          OFFSET_W-1:0] floor_offset;
  logic                                 left_bit;
  logic                                 leak_bit;
  logic                                 floor_bit;
  logic        [                   1:0] right_sum;
  logic                                 borrow;
  logic                                 carry_r;
  logic                                 borrow_r;

  // Keep the top 16 bits of a power and count the dropped bits
  function automatic logic [MANTISSA_W+SCALE_W-1:0] normalize(logic [POWER_W-1:0] value);
    logic [SCALE_W-1:0] drop;
    drop = '0;
    for (int bit_index = POWER_W - 1; bit_index >= MANTISSA_W; bit_index--) begin
      if (value[bit_index] && drop == '0) begin
        drop = SCALE_W'(bit_index - MANTISSA_W + 1);
      end
    end
    return {MANTISSA_W'(value >> drop), drop};
  endfunction

  // Bit n of a value placed at an offset, zero outside it
  function automatic logic placed_bit(logic [TERM_W-1:0] value, logic signed [OFFSET_W-1:0] offset);
    logic picked;
    picked = 1'b0;
    for (int k = 0; k < TERM_W; k++) begin
      if (offset == OFFSET_W'(k)) begin
        picked = value[k];
      end
    end
    return picked;
  endfunction

  // Sequence: load two operands and multiply, five times, then compare one bit a cycle. The
  // inputs are read as each product loads, so they must hold until o_done.
  assign margin_step = product_r inside {P_LEAK_MARGIN, P_FLOOR_MARGIN};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= L_IDLE;
      product_r <= P_LEFT;
      count_r   <= '0;
      bit_r     <= '0;
    end else begin
      case (state_r)
        L_IDLE: begin
          if (i_start) begin
            state_r   <= L_LOAD_A;
            product_r <= P_LEFT;
          end
        end

        L_LOAD_A: state_r <= L_LOAD_B;

        L_LOAD_B: begin
          state_r <= L_MULTIPLY;
          count_r <= '0;
        end

        L_MULTIPLY: begin
          count_r <= count_r + COUNT_W'(1);
          if (count_r == (margin_step ? COUNT_W'(MARGIN_W - 1) : COUNT_W'(MANTISSA_W - 1))) begin
            if (product_r == P_FLOOR_MARGIN) begin
              state_r <= L_SERIAL;
              bit_r   <= '0;
            end else begin
              state_r   <= L_LOAD_A;
              product_r <= product_e'(product_r + 3'd1);
            end
          end
        end

        L_SERIAL: begin
          bit_r <= bit_r + BIT_W'(1);
          if (bit_r == BIT_W'(WIDE_W - 1)) begin
            state_r <= L_DONE;
          end
        end

        L_DONE: state_r <= L_IDLE;

        default: state_r <= L_IDLE;
      endcase
    end
  end

  assign o_done = state_r == L_DONE;

  // Pick the power to normalize, the first operand and then the second of each product
  always_comb begin
    case (product_r)
      P_LEFT:  norm_input = state_r == L_LOAD_A ? i_weak : i_scale;
      P_LEAK:  norm_input = state_r == L_LOAD_A ? i_strong : i_level;
      default: norm_input = state_r == L_LOAD_A ? i_scale : i_floor;
    endcase
  end

  assign norm = normalize(norm_input);

  // Load the operands, clear the term and add the dropped bits to its exponent
  always_ff @(posedge i_clk) begin
    if (state_r == L_LOAD_A) begin
      case (product_r)
        P_LEFT: begin
          multiplicand_r <= TERM_W'(norm[SCALE_W+:MANTISSA_W]);
          left_exponent_r <= SCALE_W'(i_weak_exponent) + SCALE_W'(i_scale_exponent) + SCALE_W'(4)
              + norm[SCALE_W-1:0];
        end
        P_LEAK: begin
          multiplicand_r <= TERM_W'(norm[SCALE_W+:MANTISSA_W]);
          leak_exponent_r <= SCALE_W'(i_strong_exponent) + SCALE_W'(i_level_exponent)
              + norm[SCALE_W-1:0];
        end
        P_LEAK_MARGIN: multiplicand_r <= leak_r;
        P_FLOOR: begin
          multiplicand_r <= TERM_W'(norm[SCALE_W+:MANTISSA_W]);
          floor_exponent_r <= SCALE_W'(i_scale_exponent) + SCALE_W'(i_weak_exponent)
              + norm[SCALE_W-1:0];
        end
        default: multiplicand_r <= floor_r;
      endcase
    end else if (state_r == L_LOAD_B) begin
      multiplier_r <= margin_step ? MANTISSA_W'(i_margin) : norm[SCALE_W+:MANTISSA_W];
      case (product_r)
        P_LEFT:  left_exponent_r <= left_exponent_r + norm[SCALE_W-1:0];
        P_LEAK:  leak_exponent_r <= leak_exponent_r + norm[SCALE_W-1:0];
        P_FLOOR: floor_exponent_r <= floor_exponent_r + norm[SCALE_W-1:0];
        default: ;
      endcase
    end else if (state_r == L_MULTIPLY) begin
      multiplicand_r <= multiplicand_r << 1;
      multiplier_r   <= multiplier_r >> 1;
    end
  end

  // Add the shifted multiplicand into the term for every set multiplier bit, lowest bit first
  always_comb begin
    case (product_r)
      P_LEFT:                term = TERM_W'(left_r);
      P_LEAK, P_LEAK_MARGIN: term = leak_r;
      default:               term = floor_r;
    endcase
  end

  assign term_sum = term + (multiplier_r[0] ? multiplicand_r : '0);

  always_ff @(posedge i_clk) begin
    if (state_r == L_LOAD_B) begin
      case (product_r)
        P_LEFT:                left_r <= '0;
        P_LEAK, P_LEAK_MARGIN: leak_r <= '0;
        default:               floor_r <= '0;
      endcase
    end else if (state_r == L_MULTIPLY) begin
      case (product_r)
        P_LEFT:                left_r <= PRODUCT_W'(term_sum);
        P_LEAK, P_LEAK_MARGIN: leak_r <= term_sum;
        default:               floor_r <= term_sum;
      endcase
    end
  end

  // Right side minus left side, least significant bit first
  assign left_offset = OFFSET_W'(bit_r) - OFFSET_W'(left_exponent_r);
  assign leak_offset = OFFSET_W'(bit_r) - OFFSET_W'(leak_exponent_r);
  assign floor_offset = OFFSET_W'(bit_r) - OFFSET_W'(floor_exponent_r);
  assign left_bit = placed_bit(TERM_W'(left_r), left_offset);
  assign leak_bit = placed_bit(leak_r, leak_offset);
  assign floor_bit = placed_bit(floor_r, floor_offset);
  assign right_sum = 2'(leak_bit) + 2'(floor_bit) + 2'(carry_r);
  assign borrow = 2'(left_bit) + 2'(borrow_r) > 2'(right_sum[0]);

  always_ff @(posedge i_clk) begin
    if (state_r == L_MULTIPLY) begin
      carry_r  <= 1'b0;
      borrow_r <= 1'b0;
    end else if (state_r == L_SERIAL) begin
      carry_r  <= right_sum[1];
      borrow_r <= borrow;
    end
  end

  // Leak when the left side is at most the right side
  assign o_leak = !borrow_r;

`ifndef SYNTHESIS
  a_one_compare_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == L_IDLE);
`endif

endmodule
