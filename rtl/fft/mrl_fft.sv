// Radix-2^2 SDF FFT

module mrl_fft #(
    parameter int LOG2_POINTS = 11,
    parameter int DATA_W      = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic                          i_inverse,
    input  logic        [            3:0] i_shift,
    input  logic signed [     DATA_W-1:0] i_re,
    input  logic signed [     DATA_W-1:0] i_im,
    input  logic                          i_flush,
    output logic                          o_valid,
    output logic                          o_first,
    output logic        [LOG2_POINTS-1:0] o_index,
    output logic signed [     DATA_W-1:0] o_re,
    output logic signed [     DATA_W-1:0] o_im
);

  localparam int STAGES = LOG2_POINTS;
  localparam logic signed [DATA_W-1:0] GUARD_LIMIT = DATA_W'(1) <<< (DATA_W - 2);

  // Links between stages, the last one drives the outputs
  logic                          link_valid      [STAGES+1];
  logic                          link_first      [STAGES+1];
  logic                          link_inverse    [STAGES+1];
  logic signed [     DATA_W-1:0] link_re         [STAGES+1];
  logic signed [     DATA_W-1:0] link_im         [STAGES+1];
  logic        [     STAGES-1:0] stage_overflow;
  logic        [     STAGES-1:0] mult_overflow;
  logic                          overflow;

  logic                          advance;
  logic                          advance_r;
  logic                          inverse_r;
  logic        [            3:0] shift_r;
  logic                          point_inverse;
  logic        [            3:0] point_shift;
  logic                          input_valid_r;
  logic                          input_first_r;
  logic                          input_inverse_r;
  logic        [            3:0] input_shift_r;
  logic signed [     DATA_W-1:0] input_re_r;
  logic signed [     DATA_W-1:0] input_im_r;
  logic signed [     DATA_W-1:0] shifted_re;
  logic signed [     DATA_W-1:0] shifted_im;
  logic        [LOG2_POINTS-1:0] input_count_r;
  logic        [LOG2_POINTS-1:0] output_count_r;
  logic        [LOG2_POINTS-1:0] output_position;
  logic        [LOG2_POINTS-1:0] shown_position;

  // Shift right with round half to even
  function automatic logic signed [DATA_W-1:0] pre_shift(logic signed [DATA_W-1:0] value,
                                                         logic [3:0] shift);
    logic signed [DATA_W:0] widened;
    logic signed [DATA_W:0] bias;
    widened = (DATA_W + 1)'(value);
    if (shift == '0) begin
      return value;
    end
    bias = ((DATA_W + 1)'(1) <<< (shift - 1)) - 1 + (DATA_W + 1)'(value[shift]);
    return DATA_W'((widened + bias) >>> shift);
  endfunction

  // Advance on every point and every flush
  assign advance = i_valid || i_flush;

  // Hold the direction and shift of the transform
  assign point_inverse = i_first ? i_inverse : inverse_r;
  assign point_shift = i_first ? i_shift : shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inverse_r <= 1'b0;
      shift_r   <= '0;
    end else if (i_valid && i_first) begin
      inverse_r <= i_inverse;
      shift_r   <= i_shift;
    end
  end

  // Register the ports before any logic, because the caller reads its points from RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r   <= 1'b0;
      input_first_r   <= 1'b0;
      input_inverse_r <= 1'b0;
      input_shift_r   <= '0;
    end else if (advance) begin
      input_valid_r   <= i_valid;
      input_first_r   <= i_valid && i_first;
      input_inverse_r <= point_inverse;
      input_shift_r   <= point_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      input_re_r <= i_re;
      input_im_r <= i_im;
    end
  end

  // Pre-shift into the first link
  assign shifted_re = pre_shift(input_re_r, input_shift_r);
  assign shifted_im = pre_shift(input_im_r, input_shift_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid[0]   <= 1'b0;
      link_first[0]   <= 1'b0;
      link_inverse[0] <= 1'b0;
    end else if (advance) begin
      link_valid[0]   <= input_valid_r;
      link_first[0]   <= input_first_r;
      link_inverse[0] <= input_inverse_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      link_re[0] <= shifted_re;
      link_im[0] <= shifted_im;
    end
  end

  // Chain the stages, with a twiddle multiplier after every pair but the last
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam bit HAS_MULT = (s % 2 == 1) && (s < STAGES - 1);

    logic                     bf_valid;
    logic                     bf_first;
    logic                     bf_inverse;
    logic signed [DATA_W-1:0] bf_re;
    logic signed [DATA_W-1:0] bf_im;

    mrl_fft_butterfly #(
        .LOG2_POINTS(LOG2_POINTS),
        .LOG2_DELAY (STAGES - 1 - s),
        .DATA_W     (DATA_W),
        .ROTATE     (s % 2 == 1)
    ) u_butterfly (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_advance (advance),
        .i_valid   (link_valid[s]),
        .i_first   (link_first[s]),
        .i_inverse (link_inverse[s]),
        .i_re      (link_re[s]),
        .i_im      (link_im[s]),
        .o_valid   (bf_valid),
        .o_first   (bf_first),
        .o_inverse (bf_inverse),
        .o_re      (bf_re),
        .o_im      (bf_im),
        .o_overflow(stage_overflow[s])
    );

    if (HAS_MULT) begin : g_mult
      mrl_fft_twiddle_mult #(
          .LOG2_POINTS(LOG2_POINTS),
          .LOG2_GROUP (STAGES - s + 1),
          .DATA_W     (DATA_W)
      ) u_mult (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_advance (advance),
          .i_valid   (bf_valid),
          .i_first   (bf_first),
          .i_inverse (bf_inverse),
          .i_re      (bf_re),
          .i_im      (bf_im),
          .o_valid   (link_valid[s+1]),
          .o_first   (link_first[s+1]),
          .o_inverse (link_inverse[s+1]),
          .o_re      (link_re[s+1]),
          .o_im      (link_im[s+1]),
          .o_overflow(mult_overflow[s])
      );
    end else begin : g_direct
      assign link_valid[s+1]   = bf_valid;
      assign link_first[s+1]   = bf_first;
      assign link_inverse[s+1] = bf_inverse;
      assign link_re[s+1]      = bf_re;
      assign link_im[s+1]      = bf_im;
      assign mult_overflow[s]  = 1'b0;
    end
  end

  assign overflow = |stage_overflow || |mult_overflow;

  // Present each output in the cycle after its advance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b0;
    end else begin
      advance_r <= advance;
    end
  end

  assign o_valid = advance_r && link_valid[STAGES];
  assign o_first = advance_r && link_first[STAGES];
  assign o_re = link_re[STAGES];
  assign o_im = link_im[STAGES];

  // Count output points for the bit-reversed index
  assign output_position = o_first ? '0 : output_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_count_r <= '0;
    end else if (o_valid) begin
      output_count_r <= output_position + 1'b1;
    end
  end

  // Hold the index of the last output point until the next one
  assign shown_position = o_valid ? output_position : output_count_r - 1'b1;

  always_comb begin
    for (int k = 0; k < LOG2_POINTS; k++) begin
      o_index[k] = shown_position[LOG2_POINTS-1-k];
    end
  end

  // Count input points for the framing checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_count_r <= '0;
    end else if (i_valid) begin
      input_count_r <= (i_first ? '0 : input_count_r) + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Check the size
  initial begin
    assert (LOG2_POINTS >= 3 && LOG2_POINTS <= 11)
    else $fatal(1, "mrl_fft: LOG2_POINTS %0d outside 3 to 11", LOG2_POINTS);
  end

  logic since_reset_r;

  // Count cycles since reset, up to one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= 1'b0;
    end else begin
      since_reset_r <= 1'b1;
    end
  end

  a_valid_flush_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_flush))
  else $error("mrl_fft: i_valid and i_flush together");

  a_first_starts_transform :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_first |-> input_count_r == '0)
  else $error("mrl_fft: i_first after %0d points of a transform", input_count_r);

  a_points_follow_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first |-> input_count_r != '0)
  else $error("mrl_fft: point without i_first at the start of a transform");

  a_flush_between_transforms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> input_count_r == '0)
  else $error("mrl_fft: i_flush inside a transform");

  a_inverse_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first |-> i_inverse == inverse_r && i_shift == shift_r)
  else $error("mrl_fft: i_inverse or i_shift changed inside a transform");

  // One guard bit after the pre-shift keeps every stage inside the data range
  a_input_guard_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance_r && input_valid_r |-> shifted_re >= -GUARD_LIMIT && shifted_re <= GUARD_LIMIT &&
          shifted_im >= -GUARD_LIMIT && shifted_im <= GUARD_LIMIT)
  else
    $error(
        "mrl_fft: pre-shifted input (%0d, %0d) beyond 2^%0d", shifted_re, shifted_im, DATA_W - 2
    );

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
  else $error("mrl_fft: a stage saturated");

  // Never look back past a reset, because the reset moves the held index.
  a_outputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid && since_reset_r |-> $stable(
      {o_re, o_im, o_index}
  ))
  else $error("mrl_fft: an output changed between output points");

  a_output_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_first |-> output_count_r != '0)
  else $error("mrl_fft: output point without o_first at the start of a transform");
`endif

endmodule
