// Replica frequency of the cross-correlation check

module mrl_acq_xcorr_line
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [FREQ_W-1:0] i_difference,
    input  logic        [FREQ_W-1:0] i_uncertainty,
    output logic signed [FREQ_W-1:0] o_replica
);

  localparam int LINE_TOP_W = 17;

  logic signed [   FREQ_W+15:0] line_product;
  logic signed [LINE_TOP_W-1:0] line_top_r;
  logic signed [          15:0] line_number_r;
  logic signed [          35:0] line_high_r;
  logic signed [          35:0] line_low_r;
  logic signed [          35:0] line_frequency;
  logic signed [    FREQ_W+7:0] line_error;
  logic signed [    FREQ_W+7:0] uncertainty;

  // Move the difference toward the nearest line by the uncertainty. Both constants are sums of
  // powers of two (16,368 = 2^14 - 2^4, 262,395 = 2^18 + 2^8 - 2^2 - 1).
  if (LINE_RECIPROCAL != 16_368 || LINE_STEP != 32'd262_395) begin : g_line_constants
    $error("mrl_acq_xcorr_line: the line constants changed, so must the shift and add terms");
  end

  // Round the line number from the bits above 2^31 of the product
  assign line_product = ((FREQ_W + 16)'(i_difference) <<< 14) - ((FREQ_W + 16)'(i_difference) <<< 4);

  always_ff @(posedge i_clk) begin
    line_top_r <= LINE_TOP_W'(line_product >>> 31);
    line_number_r <= 16'((LINE_TOP_W + 1)'(line_top_r) + (LINE_TOP_W + 1)'(1) >>> 1);
    line_high_r <= (36'(line_number_r) <<< 18) + (36'(line_number_r) <<< 8);
    line_low_r <= (36'(line_number_r) <<< 2) + 36'(line_number_r);
    line_frequency <= line_high_r - line_low_r;
  end

  assign line_error  = (FREQ_W + 8)'(i_difference) - (FREQ_W + 8)'(line_frequency);
  assign uncertainty = (FREQ_W + 8)'(i_uncertainty);

  // Replica frequency, valid once the difference has stood for the four register stages
  always_comb begin
    if (line_error > uncertainty) begin
      o_replica = i_difference - $signed(i_uncertainty);
    end else if (line_error < -uncertainty) begin
      o_replica = i_difference + $signed(i_uncertainty);
    end else begin
      o_replica = FREQ_W'(line_frequency);
    end
  end

`ifndef SYNTHESIS
  // The replica never moves further than the uncertainty from the difference
  logic signed [FREQ_W:0] replica_move;
  logic signed [FREQ_W:0] replica_bound;
  assign replica_move  = (FREQ_W + 1)'(o_replica) - (FREQ_W + 1)'(i_difference);
  assign replica_bound = $signed({1'b0, i_uncertainty});

  a_replica_near :
  assert property (@(posedge i_clk) replica_move <= replica_bound && replica_move >= -replica_bound);
`endif

endmodule
