// FFT butterfly stage

module mrl_fft_butterfly #(
    parameter int LOG2_POINTS = 11,
    parameter int LOG2_DELAY  = 10,
    parameter int DATA_W      = 16,
    parameter bit ROTATE      = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_advance,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic                     i_inverse,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_inverse,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic                     o_overflow
);

  localparam logic [LOG2_POINTS-1:0] DELAY = LOG2_POINTS'(1) << LOG2_DELAY;
  localparam logic [LOG2_POINTS-1:0] LAST_POSITION = '1;
  localparam logic signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic signed [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};

  logic        [LOG2_POINTS-1:0] position_r;
  logic        [LOG2_POINTS-1:0] position;
  logic                          second_half;
  logic                          rotate_point;
  logic        [   LOG2_DELAY:0] drain_r;
  logic                          drain_inverse_r;

  logic signed [     DATA_W-1:0] x_re;
  logic signed [     DATA_W-1:0] x_im;
  logic signed [     DATA_W-1:0] delayed_re;
  logic signed [     DATA_W-1:0] delayed_im;
  logic signed [       DATA_W:0] sum_re;
  logic signed [       DATA_W:0] sum_im;
  logic signed [       DATA_W:0] diff_re;
  logic signed [       DATA_W:0] diff_im;
  logic signed [     DATA_W-1:0] store_re;
  logic signed [     DATA_W-1:0] store_im;
  logic signed [     DATA_W-1:0] result_re;
  logic signed [     DATA_W-1:0] result_im;
  logic        [   2*DATA_W-1:0] line_in;
  logic        [   2*DATA_W-1:0] line_out;

  logic                          out_valid;
  logic                          out_first;
  logic                          out_inverse;

  // Halve with round half to even
  function automatic logic signed [DATA_W-1:0] halve(logic signed [DATA_W:0] value);
    return DATA_W'(value >>> 1) + DATA_W'(value[1] & value[0]);
  endfunction

  // Negate with saturation at the most negative value
  function automatic logic signed [DATA_W-1:0] negate(logic signed [DATA_W-1:0] value);
    return (value == DATA_MIN) ? DATA_MAX : -value;
  endfunction

  // Track the input position
  assign position = i_first ? '0 : position_r;
  assign second_half = position[LOG2_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else if (i_advance) begin
      position_r <= position + 1'b1;
    end
  end

  // Rotate the last quarter of each group by -j, or by +j in an inverse transform
  if (ROTATE) begin : g_rotate
    assign rotate_point = position[LOG2_DELAY+1] & position[LOG2_DELAY];
  end else begin : g_no_rotate
    assign rotate_point = 1'b0;
  end

  always_comb begin
    x_re = i_re;
    x_im = i_im;
    o_overflow = 1'b0;
    if (rotate_point) begin
      if (i_inverse) begin
        x_re = negate(i_im);
        x_im = i_re;
        o_overflow = i_advance && i_valid && i_im == DATA_MIN;
      end else begin
        x_re = i_im;
        x_im = negate(i_re);
        o_overflow = i_advance && i_valid && i_re == DATA_MIN;
      end
    end
  end

  // Store the first half
  assign line_in = {store_re, store_im};
  assign delayed_re = line_out[2*DATA_W-1:DATA_W];
  assign delayed_im = line_out[DATA_W-1:0];

  mrl_fft_delay #(
      .LOG2_DEPTH(LOG2_DELAY),
      .WIDTH     (2 * DATA_W)
  ) u_delay (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(i_advance),
      .i_data   (line_in),
      .o_data   (line_out)
  );

  // Add and subtract
  assign sum_re  = delayed_re + x_re;
  assign sum_im  = delayed_im + x_im;
  assign diff_re = delayed_re - x_re;
  assign diff_im = delayed_im - x_im;

  always_comb begin
    if (second_half) begin
      result_re = halve(sum_re);
      result_im = halve(sum_im);
      store_re  = halve(diff_re);
      store_im  = halve(diff_im);
    end else begin
      result_re = delayed_re;
      result_im = delayed_im;
      store_re  = x_re;
      store_im  = x_im;
    end
  end

  // Tag the output. For DELAY advances after a transform ends, the stage still emits its
  // differences, and a new transform may already be entering.
  always_comb begin
    if (drain_r != '0) begin
      out_valid   = 1'b1;
      out_first   = 1'b0;
      out_inverse = drain_inverse_r;
    end else begin
      out_valid   = i_valid && position >= DELAY;
      out_first   = i_valid && position == DELAY;
      out_inverse = i_inverse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r         <= '0;
      drain_inverse_r <= 1'b0;
    end else if (i_advance) begin
      if (i_valid && position == LAST_POSITION) begin
        drain_r         <= (LOG2_DELAY + 1)'(1) << LOG2_DELAY;
        drain_inverse_r <= i_inverse;
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  // Register the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid   <= 1'b0;
      o_first   <= 1'b0;
      o_inverse <= 1'b0;
    end else if (i_advance) begin
      o_valid   <= out_valid;
      o_first   <= out_first;
      o_inverse <= out_inverse;
    end
  end

  // Load the data only with an output point, so the last stage holds it between points
  always_ff @(posedge i_clk) begin
    if (i_advance && out_valid) begin
      o_re <= result_re;
      o_im <= result_im;
    end
  end

`ifndef SYNTHESIS
  // Drain and new-transform outputs never overlap
  a_drain_first_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && drain_r != '0 |-> position < DELAY)
  else $error("mrl_fft_butterfly: draining while the input is in a second half");

  // A transform enters whole, so position 0 carries its first point
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_valid && !i_first |-> position_r != '0)
  else $error("mrl_fft_butterfly: transform without a first point");

  // Rotation stays inside the data range
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_overflow)
  else $error("mrl_fft_butterfly: rotation saturated");
`endif

endmodule
