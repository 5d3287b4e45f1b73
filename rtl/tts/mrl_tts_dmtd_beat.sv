// DDMTD beat sampler and edge tagger

module mrl_tts_dmtd_beat
  import mrl_tts_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_sampled_clk,
    input  logic                    i_enable,
    input  logic [    GLITCH_W-1:0] i_glitch,
    input  logic [DMTD_COUNT_W-1:0] i_run_count,
    input  logic [    PERIOD_W-1:0] i_lost_limit,
    input  logic [    PERIOD_W-1:0] i_period_low,
    input  logic [    PERIOD_W-1:0] i_period_high,
    output logic                    o_edge,
    output logic [DMTD_COUNT_W-1:0] o_tag,
    output logic [    PERIOD_W-1:0] o_period,
    output logic                    o_outside,
    output logic                    o_lost
);

  logic                    beat;
  logic                    opposite;
  logic                    run_done;
  logic                    rising;
  logic                    reported;
  logic [DMTD_COUNT_W-1:0] span;
  logic [    PERIOD_W-1:0] period;

  logic                    level_r;
  logic [    GLITCH_W-1:0] run_r;
  logic                    edge_r;
  logic [DMTD_COUNT_W-1:0] tag_r;
  logic [    PERIOD_W-1:0] silence_r;
  logic                    lost_r;
  logic                    rearm_r;
  logic [    PERIOD_W-1:0] period_r;
  logic                    measured_r;
  logic                    outside_r;

  // Sample the clock. This flop's data path is the one untimed path of the method.
  mrl_sync u_sampler (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_sampled_clk),
      .o_sync (beat)
  );

  // Deglitch
  assign opposite = beat != level_r;
  assign run_done = opposite && GLITCH_W'(run_r + 1'b1) == i_glitch;
  assign rising   = run_done && beat;
  assign reported = rising && !rearm_r;

  // Measure the period between two edges of one run
  assign span     = i_run_count - tag_r;
  assign period   = |span[DMTD_COUNT_W-1:PERIOD_W] ? '1 : span[PERIOD_W-1:0];

  // Start declared high, so that a beat already high at enable makes no edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      level_r <= 1'b1;
      run_r   <= '0;
    end else if (!opposite || run_done) begin
      level_r <= run_done ? beat : level_r;
      run_r   <= '0;
    end else begin
      run_r <= run_r + 1'b1;
    end
  end

  // Tag edges, time out a silent beat. The first rise after a loss is not reported, because a
  // clock that stopped low and starts again makes a rising step anywhere in the beat.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r     <= 1'b0;
      tag_r      <= '0;
      silence_r  <= '0;
      lost_r     <= 1'b1;
      rearm_r    <= 1'b0;
      period_r   <= '0;
      measured_r <= 1'b0;
    end else if (!i_enable) begin
      edge_r    <= 1'b0;
      silence_r <= '0;
      lost_r    <= 1'b1;
      rearm_r   <= 1'b0;
      period_r  <= '0;
      measured_r <= 1'b0;
    end else begin
      edge_r     <= reported;
      measured_r <= reported && !lost_r;
      if (reported) begin
        tag_r     <= i_run_count;
        silence_r <= '0;
        lost_r    <= 1'b0;
        if (!lost_r) begin
          period_r <= period;
        end
      end else if (silence_r != i_lost_limit) begin
        silence_r <= silence_r + 1'b1;
      end else if (!lost_r) begin
        lost_r   <= 1'b1;
        rearm_r  <= 1'b1;
        period_r <= '0;
      end else if (rising) begin
        rearm_r <= 1'b0;
      end
    end
  end

  // Judge a measured period a cycle later, to keep the compare out of the subtraction's cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      outside_r <= 1'b0;
    end else if (measured_r) begin
      outside_r <= period_r < i_period_low || period_r > i_period_high;
    end
  end

  assign o_edge    = edge_r;
  assign o_tag     = tag_r;
  assign o_period  = period_r;
  assign o_outside = outside_r;
  assign o_lost    = lost_r;

`ifndef SYNTHESIS
  logic since_enable_r;

  // Count cycles since reset or disable, up to one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      since_enable_r <= 1'b0;
    end else begin
      since_enable_r <= 1'b1;
    end
  end

  // A declared run never exceeds the threshold
  property p_run_below_glitch;
    @(posedge i_clk) disable iff (!i_rst_n || !i_enable) run_r < i_glitch;
  endproperty
  a_run_below_glitch :
  assert property (p_run_below_glitch);

  // Two edges of one beat are at least two cycles apart
  property p_edge_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || !i_enable) edge_r |-> !reported;
  endproperty
  a_edge_spacing :
  assert property (p_edge_spacing);

  // A beat is lost only after a silence of the full limit
  // Never look back past a reset or a disable, because both raise the lost flag.
  property p_lost_after_silence;
    @(posedge i_clk) disable iff (!i_rst_n || !i_enable) since_enable_r && $rose(
        lost_r
    ) |-> $past(
        silence_r == i_lost_limit
    );
  endproperty
  a_lost_after_silence :
  assert property (p_lost_after_silence);

  // An ignored rise only follows a loss
  property p_rearm_while_lost;
    @(posedge i_clk) disable iff (!i_rst_n || !i_enable) rearm_r |-> lost_r;
  endproperty
  a_rearm_while_lost :
  assert property (p_rearm_while_lost);
`endif

endmodule
