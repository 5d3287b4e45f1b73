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
  localparam int WIDE_W = 136;
  localparam int STAGES = 8;
  localparam int MARGIN_PRODUCT_W = 2 * MANTISSA_W + MARGIN_W + 3;

  logic        [            STAGES-1:0] stage_r;
  logic        [MANTISSA_W+SCALE_W-1:0] weak_norm;
  logic        [MANTISSA_W+SCALE_W-1:0] scale_norm;
  logic        [MANTISSA_W+SCALE_W-1:0] strong_norm;
  logic        [MANTISSA_W+SCALE_W-1:0] level_norm;
  logic        [MANTISSA_W+SCALE_W-1:0] floor_norm;
  logic signed [          MANTISSA_W:0] weak_mantissa_r;
  logic signed [          MANTISSA_W:0] scale_mantissa_r;
  logic signed [          MANTISSA_W:0] strong_mantissa_r;
  logic signed [          MANTISSA_W:0] level_mantissa_r;
  logic signed [          MANTISSA_W:0] floor_mantissa_r;
  logic        [           SCALE_W-1:0] left_exponent_r;
  logic        [           SCALE_W-1:0] leak_exponent_r;
  logic        [           SCALE_W-1:0] floor_exponent_r;
  logic signed [      2*MANTISSA_W+1:0] left_product;
  logic signed [      2*MANTISSA_W+1:0] leak_product;
  logic signed [      2*MANTISSA_W+1:0] floor_product;
  logic signed [  MARGIN_PRODUCT_W-1:0] leak_margin;
  logic signed [  MARGIN_PRODUCT_W-1:0] floor_margin;
  logic        [            WIDE_W-1:0] left_wide_r;
  logic        [            WIDE_W-1:0] leak_wide_r;
  logic        [            WIDE_W-1:0] floor_wide_r;
  logic        [            WIDE_W-1:0] right_wide_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_start};
    end
  end

  // Normalize the five powers
  assign weak_norm   = normalize(i_weak);
  assign scale_norm  = normalize(i_scale);
  assign strong_norm = normalize(i_strong);
  assign level_norm  = normalize(i_level);
  assign floor_norm  = normalize(i_floor);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      weak_mantissa_r <= {1'b0, weak_norm[SCALE_W+:MANTISSA_W]};
      scale_mantissa_r <= {1'b0, scale_norm[SCALE_W+:MANTISSA_W]};
      strong_mantissa_r <= {1'b0, strong_norm[SCALE_W+:MANTISSA_W]};
      level_mantissa_r <= {1'b0, level_norm[SCALE_W+:MANTISSA_W]};
      floor_mantissa_r <= {1'b0, floor_norm[SCALE_W+:MANTISSA_W]};
      left_exponent_r <= SCALE_W'(i_weak_exponent) + SCALE_W'(i_scale_exponent)
          + weak_norm[SCALE_W-1:0] + scale_norm[SCALE_W-1:0];
      leak_exponent_r <= SCALE_W'(i_strong_exponent) + SCALE_W'(i_level_exponent)
          + strong_norm[SCALE_W-1:0] + level_norm[SCALE_W-1:0];
      floor_exponent_r <= SCALE_W'(i_scale_exponent) + SCALE_W'(i_weak_exponent)
          + scale_norm[SCALE_W-1:0] + floor_norm[SCALE_W-1:0];
    end
  end

  // Mantissa products, then the margin on the right side
  mrl_acq_mul #(
      .A_W(MANTISSA_W + 1),
      .B_W(MANTISSA_W + 1)
  ) u_left (
      .i_clk    (i_clk),
      .i_a      (weak_mantissa_r),
      .i_b      (scale_mantissa_r),
      .o_product(left_product)
  );

  mrl_acq_mul #(
      .A_W(MANTISSA_W + 1),
      .B_W(MANTISSA_W + 1)
  ) u_leak (
      .i_clk    (i_clk),
      .i_a      (strong_mantissa_r),
      .i_b      (level_mantissa_r),
      .o_product(leak_product)
  );

  mrl_acq_mul #(
      .A_W(MANTISSA_W + 1),
      .B_W(MANTISSA_W + 1)
  ) u_floor (
      .i_clk    (i_clk),
      .i_a      (scale_mantissa_r),
      .i_b      (floor_mantissa_r),
      .o_product(floor_product)
  );

  mrl_acq_mul #(
      .A_W(2 * MANTISSA_W + 2),
      .B_W(MARGIN_W + 1)
  ) u_leak_margin (
      .i_clk    (i_clk),
      .i_a      (leak_product),
      .i_b      ({1'b0, i_margin}),
      .o_product(leak_margin)
  );

  mrl_acq_mul #(
      .A_W(2 * MANTISSA_W + 2),
      .B_W(MARGIN_W + 1)
  ) u_floor_margin (
      .i_clk    (i_clk),
      .i_a      (floor_product),
      .i_b      ({1'b0, i_margin}),
      .o_product(floor_margin)
  );

  // Align the three terms in 136 bits, because the largest exponent sum is 94
  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      left_wide_r  <= WIDE_W'(left_product) << (left_exponent_r + SCALE_W'(4));
      leak_wide_r  <= WIDE_W'(leak_margin) << leak_exponent_r;
      floor_wide_r <= WIDE_W'(floor_margin) << floor_exponent_r;
    end
  end

  // Add, then compare
  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      right_wide_r <= leak_wide_r + floor_wide_r;
    end
    if (stage_r[6]) begin
      o_leak <= left_wide_r <= right_wide_r;
    end
  end

  assign o_done = stage_r[STAGES-1];

`ifndef SYNTHESIS
  a_one_compare_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> stage_r == '0);
`endif

endmodule
