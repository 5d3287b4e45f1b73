// Sample decode and IF mixer

module mrl_fe_mixer
  import mrl_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sample_valid,
    input  logic       [RAW_W-1:0] i_sample_i,
    input  logic       [RAW_W-1:0] i_sample_q,
    input  fe_cfg_t                i_cfg,
    output logic                   o_sample_accept,
    output logic                   o_overrun,
    output logic                   o_bb_valid,
    output bb_sample_t             o_bb
);

  localparam int GAP_W = $clog2(FRAME_CYCLES + 1);
  localparam int MIX_W = 5;
  localparam logic signed [MIX_W-1:0] BB_LIMIT = MIX_W'(7);

  logic                         accept;
  logic        [     GAP_W-1:0] gap_r;
  logic        [     NCO_W-1:0] phase_r;
  logic                         decoded_valid_r;
  logic signed [           2:0] decoded_i_r;
  logic signed [           2:0] decoded_q_r;
  logic        [LO_PHASE_W-1:0] lo_phase_r;
  logic signed [      LO_W-1:0] lo_cos_value;
  logic signed [      LO_W-1:0] lo_sin_value;
  logic signed [     MIX_W-1:0] mixed_i;
  logic signed [     MIX_W-1:0] mixed_q;
  logic                         bb_valid_r;
  bb_sample_t                   bb_r;

  // Clip to the symmetric range
  function automatic logic signed [BB_W-1:0] saturate(logic signed [MIX_W-1:0] value);
    if (value > BB_LIMIT) begin
      return BB_W'(BB_LIMIT);
    end
    if (value < -BB_LIMIT) begin
      return BB_W'(-BB_LIMIT);
    end
    return BB_W'(value);
  endfunction

  // Check strobe spacing
  assign accept = i_rst_n && i_sample_valid && (gap_r == GAP_W'(FRAME_CYCLES));
  assign o_sample_accept = accept;
  assign o_overrun = i_rst_n && i_sample_valid && !accept;

  // Count cycles since the last accepted strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_W'(FRAME_CYCLES);
    end else if (accept) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != GAP_W'(FRAME_CYCLES)) begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

  // Decode and step the IF NCO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= '0;
      decoded_valid_r <= 1'b0;
      decoded_i_r     <= '0;
      decoded_q_r     <= '0;
      lo_phase_r      <= '0;
    end else begin
      decoded_valid_r <= accept;
      if (accept) begin
        decoded_i_r <= decode_sign_magnitude(i_sample_i);
        decoded_q_r <= (i_cfg.format == FORMAT_COMPLEX) ? decode_sign_magnitude(i_sample_q) : '0;
        lo_phase_r  <= phase_r[NCO_W-1-:LO_PHASE_W];
        phase_r     <= phase_r + i_cfg.if_step;
      end
    end
  end

  // Mix down to baseband
  assign lo_cos_value = lo_cos(lo_phase_r);
  assign lo_sin_value = lo_sin(lo_phase_r);
  assign mixed_i = MIX_W'(decoded_i_r * lo_cos_value) + MIX_W'(decoded_q_r * lo_sin_value);
  assign mixed_q = MIX_W'(decoded_q_r * lo_cos_value) - MIX_W'(decoded_i_r * lo_sin_value);

  // Hold the sample for the whole frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bb_valid_r <= 1'b0;
      bb_r       <= '0;
    end else begin
      bb_valid_r <= decoded_valid_r;
      if (decoded_valid_r) begin
        bb_r.i <= saturate(mixed_i);
        bb_r.q <= saturate(mixed_q);
      end
    end
  end

  assign o_bb_valid = bb_valid_r;
  assign o_bb = bb_r;

`ifndef SYNTHESIS
  localparam int LOOKBACK = FRAME_CYCLES - 1;
  localparam int SINCE_RESET_W = $clog2(LOOKBACK + 1);

  logic [SINCE_RESET_W-1:0] since_reset_r;

  // Count cycles since reset, up to the longest look-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != SINCE_RESET_W'(LOOKBACK)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Accepted strobes at least a frame apart
  // Never look back past a reset, because the first strobe after it is accepted however soon it
  // follows one accepted before it.
  for (genvar distance = 1; distance < FRAME_CYCLES; distance++) begin : g_spacing
    a_accept_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && since_reset_r >= SINCE_RESET_W'(distance) |-> !$past(
        accept, distance
    ))
    else $error("mrl_fe_mixer: accepted strobes %0d cycles apart", distance);
  end

  // Accept and overrun exclusive
  a_accept_or_overrun :
  assert property (@(posedge i_clk) !(o_sample_accept && o_overrun))
  else $error("mrl_fe_mixer: strobe both accepted and dropped");

  // Baseband inside the symmetric range
  a_bb_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bb_valid |-> (o_bb.i != -8) && (o_bb.q != -8))
  else $error("mrl_fe_mixer: baseband sample at -8");
`endif

endmodule
