// Reference edge position from the latest DDMTD result

module mrl_tts_stamp_phase
  import mrl_tts_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dmtd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_dmtd_result_t               i_dmtd_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_dmtd_enabled,
    input  logic             [        4:0] i_dmtd_k,
    input  logic                           i_dmtd_lost,
    output logic             [PHASE_W-1:0] o_position,
    output logic                           o_fine
);

  localparam int SLOPE_W = PERIOD_W + 1;
  localparam int COUNT_W = DMTD_K_MAX + 1;
  localparam int DEPTH_W = DMTD_K_MAX + 1;
  localparam int AGE_W = COUNT_W + 1;
  localparam int AGE_LOW_W = AGE_W / 2;
  localparam int PART_W = SLOPE_W + AGE_LOW_W + 1;
  localparam int PRODUCT_W = SLOPE_W + AGE_W;
  localparam int SHIFT_W = 5;

  // The age adds the DDMTD delivery time and this pipeline to the cycles counted since arrival
  localparam logic [DEPTH_W-1:0] AGE_OFFSET = DEPTH_W'(11);

  // Extrapolations beyond 1/8 cycle are not trusted
  localparam logic signed [PRODUCT_W-1:0] EXTRAPOLATION_LIMIT = PRODUCT_W'(1 << (PHASE_W - 3));

  // Result
  logic signed [PHASE_W-1:0] phase_r;
  logic signed [SLOPE_W-1:0] slope_r;
  logic [DEPTH_W-1:0] age_base_r;
  logic steep_r;
  logic [1:0] results_r;
  logic [COUNT_W-1:0] count_r;

  // Pipeline
  logic [AGE_W-1:0] age_a_r;
  logic signed [SLOPE_W-1:0] slope_a_r;
  logic signed [PHASE_W-1:0] phase_a_r;
  logic fine_a_r;
  logic signed [PART_W-1:0] high_b_r;
  logic signed [PART_W-1:0] low_b_r;
  logic signed [PHASE_W-1:0] phase_b_r;
  logic fine_b_r;
  logic signed [PRODUCT_W-1:0] product_c_r;
  logic signed [PHASE_W-1:0] phase_c_r;
  logic fine_c_r;
  logic [PHASE_W-1:0] position_r;
  logic fine_r;

  // Arrival arithmetic
  logic [4:0] k_r;
  logic k_valid;
  logic [DEPTH_W-1:0] beat;
  logic [DEPTH_W-1:0] depth_wrapped;
  logic [DEPTH_W-1:0] depth;
  logic signed [SLOPE_W-1:0] slope;
  logic [SLOPE_W-1:0] slope_magnitude;
  logic ambiguous;
  logic [COUNT_W:0] stale_limit;
  logic [SHIFT_W-1:0] product_shift;
  logic signed [PRODUCT_W-1:0] extrapolation;

  // Keep a copy of k, which only changes while the DDMTD is disabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r <= 5'(DMTD_K_MIN);
    end else begin
      k_r <= i_dmtd_k;
    end
  end

  assign k_valid = k_r >= 5'(DMTD_K_MIN) && k_r <= 5'(DMTD_K_MAX);
  assign beat = DEPTH_W'(1) << k_r;

  // Measure the age from the local beat edge, which comes (phase mod 1) * N helper cycles before
  // the reference beat edge. When the local beat is longer than N, a small phase may also belong
  // to the local edge one beat earlier, so the middle of the two is taken.
  assign depth_wrapped = DEPTH_W'($unsigned(i_dmtd_result.phase)) >> (5'(PHASE_W) - k_r);
  assign ambiguous = {1'b0, i_dmtd_result.local_period} > SLOPE_W'(beat)
      && SLOPE_W'(depth_wrapped) + SLOPE_W'(beat) < {1'b0, i_dmtd_result.local_period};
  assign depth = ambiguous ? depth_wrapped + (beat >> 1) : depth_wrapped;

  // Take the phase change per beat from the two beat periods, which stays right when the local
  // beat skips or repeats an edge between two results
  assign slope = $signed(
      SLOPE_W'(i_dmtd_result.ref_period)
  ) - $signed(
      SLOPE_W'(i_dmtd_result.local_period)
  );
  assign slope_magnitude = slope[SLOPE_W-1] ? SLOPE_W'(-slope) : SLOPE_W'(slope);

  // Keep the latest result and count the cycles since it arrived. The first result of a run has
  // no beat periods yet, so the position is trusted from the second.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      results_r <= '0;
      count_r   <= '0;
    end else begin
      if (!i_dmtd_enabled || i_dmtd_lost || !k_valid || k_r != i_dmtd_k) begin
        results_r <= '0;
      end else if (i_dmtd_valid && results_r != 2'd2) begin
        results_r <= results_r + 1'b1;
      end
      if (i_dmtd_valid) begin
        count_r <= '0;
      end else if (count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dmtd_valid) begin
      phase_r    <= i_dmtd_result.phase;
      slope_r    <= slope;
      age_base_r <= depth + AGE_OFFSET;
      steep_r    <= slope_magnitude > SLOPE_W'(beat >> 4);
    end
  end

  // Form the age
  assign stale_limit = ((COUNT_W + 1)'(beat) << 1) - (COUNT_W + 1)'(5);

  always_ff @(posedge i_clk) begin
    age_a_r   <= AGE_W'(count_r) + AGE_W'(age_base_r);
    slope_a_r <= slope_r;
    phase_a_r <= phase_r;
  end

  // Multiply the slope by each half of the age
  always_ff @(posedge i_clk) begin
    high_b_r  <= PART_W'(slope_a_r * $signed({1'b0, age_a_r[AGE_W-1:AGE_LOW_W]}));
    low_b_r   <= PART_W'(slope_a_r * $signed({1'b0, age_a_r[AGE_LOW_W-1:0]}));
    phase_b_r <= phase_a_r;
  end

  // Sum the partial products
  always_ff @(posedge i_clk) begin
    product_c_r <= (PRODUCT_W'(high_b_r) <<< AGE_LOW_W) + PRODUCT_W'(low_b_r);
    phase_c_r   <= phase_b_r;
  end

  // Scale by 2^(16 - 2k) and add to the phase
  assign product_shift = SHIFT_W'({k_r, 1'b0} - 6'(PHASE_W));
  assign extrapolation = product_c_r >>> product_shift;

  always_ff @(posedge i_clk) begin
    position_r <= phase_c_r + extrapolation[PHASE_W-1:0];
  end

  // Carry the fine conditions along the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_a_r <= 1'b0;
      fine_b_r <= 1'b0;
      fine_c_r <= 1'b0;
      fine_r   <= 1'b0;
    end else begin
      fine_a_r <= results_r == 2'd2 && k_valid && !steep_r && (COUNT_W + 1)'(count_r) < stale_limit;
      fine_b_r <= fine_a_r;
      fine_c_r <= fine_b_r;
      fine_r   <= fine_c_r && extrapolation <= EXTRAPOLATION_LIMIT
          && extrapolation >= -EXTRAPOLATION_LIMIT;
    end
  end

  assign o_position = position_r;
  assign o_fine     = fine_r;

`ifndef SYNTHESIS
  // The age never overflows its width
  a_age_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      AGE_W'(count_r) + AGE_W'(age_base_r) >= AGE_W'(count_r));

  // A fine position needs two results since the DDMTD was last enabled or lost
  a_fine_needs_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fine_a_r |-> $past(results_r) == 2'd2);
`endif

endmodule
