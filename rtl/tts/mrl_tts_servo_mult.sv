// Servo gain multiplier

module mrl_tts_servo_mult
  import mrl_tts_pkg::*;
#(
    parameter int GAIN_W  = GAIN_MANT_W,
    parameter int VALUE_W = OUT_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic signed [        GAIN_W-1:0] i_gain,
    input  logic signed [       VALUE_W-1:0] i_value,
    output logic                             o_valid,
    output logic signed [GAIN_W+VALUE_W-1:0] o_product
);

  localparam int LOW_W = VALUE_W / 2;
  localparam int HIGH_W = VALUE_W - LOW_W;
  localparam int PRODUCT_W = GAIN_W + VALUE_W;

  logic                            stage1_valid_r;
  logic signed [   GAIN_W+LOW_W:0] low_part_r;
  logic signed [GAIN_W+HIGH_W-1:0] high_part_r;
  logic                            stage2_valid_r;
  logic signed [    PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  // Split the value so each stage holds half the partial products
  always_ff @(posedge i_clk) begin
    low_part_r  <= i_gain * $signed({1'b0, i_value[LOW_W-1:0]});
    high_part_r <= i_gain * $signed(i_value[VALUE_W-1:LOW_W]);
    product_r   <= (PRODUCT_W'(high_part_r) <<< LOW_W) + PRODUCT_W'(low_part_r);
  end

  assign o_valid   = stage2_valid_r;
  assign o_product = product_r;

`ifndef SYNTHESIS
  // Fixed latency
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);
`endif

endmodule
