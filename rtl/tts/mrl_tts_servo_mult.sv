// Servo gain multiplier

module mrl_tts_servo_mult
  import mrl_tts_pkg::*;
#(
    parameter int GAIN_W  = GAIN_MANT_W,
    parameter int VALUE_W = OUT_W,
    parameter int SLICE_W = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic signed [        GAIN_W-1:0] i_gain,
    input  logic signed [       VALUE_W-1:0] i_value,
    output logic                             o_valid,
    output logic signed [GAIN_W+VALUE_W-1:0] o_product
);

  localparam int SLICES = VALUE_W / SLICE_W;
  localparam int PART_W = GAIN_W + SLICE_W + 1;
  localparam int PRODUCT_W = GAIN_W + VALUE_W;

  logic                        stage1_valid_r;
  logic signed [   PART_W-1:0] part_r         [SLICES];
  logic                        stage2_valid_r;
  logic signed [PRODUCT_W-1:0] product_r;
  logic signed [PRODUCT_W-1:0] part_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  // Multiply each byte of the value in the first stage. Only the top byte carries the sign.
  always_ff @(posedge i_clk) begin
    for (int slice = 0; slice < SLICES - 1; slice++) begin
      part_r[slice] <= i_gain * $signed({1'b0, i_value[slice*SLICE_W+:SLICE_W]});
    end
    part_r[SLICES-1] <= i_gain * $signed(i_value[VALUE_W-1-:SLICE_W]);
  end

  // Add the shifted parts in the second
  always_comb begin
    part_sum = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      part_sum = part_sum + (PRODUCT_W'(part_r[slice]) <<< (slice * SLICE_W));
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= part_sum;
  end

  assign o_valid   = stage2_valid_r;
  assign o_product = product_r;

`ifndef SYNTHESIS
  // Fixed latency
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);
`endif

endmodule
