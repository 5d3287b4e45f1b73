// DDMTD phase, unwrap and average

module mrl_tts_dmtd_phase
  import mrl_tts_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_enable,
    input  logic             [         4:0] i_k,
    input  logic             [         3:0] i_m,
    // reference beat
    input  logic                            i_ref_edge,
    input  logic             [ PHASE_W-1:0] i_ref_tag,
    input  logic                            i_ref_lost,
    input  logic             [PERIOD_W-1:0] i_ref_period,
    input  logic                            i_ref_outside,
    // local beat
    input  logic             [ PHASE_W-1:0] i_local_tag,
    input  logic                            i_local_lost,
    input  logic             [PERIOD_W-1:0] i_local_period,
    input  logic                            i_local_outside,
    // result to the crossing
    output logic                            o_valid,
    input  logic                            i_ready,
    output tts_dmtd_result_t                o_result
);

  localparam int SUM_W = UNWRAP_W + DMTD_M_MAX;
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;

  logic                         go;
  logic                         first;
  logic        [   PHASE_W-1:0] tag_difference;
  logic        [   PHASE_W-1:0] phase;
  logic        [   PHASE_W-1:0] delta;
  logic        [DMTD_M_MAX-1:0] count_in;
  logic        [DMTD_M_MAX-1:0] window_mask;
  logic signed [  UNWRAP_W-1:0] average;
  logic signed [     SUM_W-1:0] addend;

  logic                         run_r;
  logic                         valid1_r;
  logic                         valid2_r;
  logic                         valid3_r;
  logic                         valid4_r;
  logic                         first1_r;
  logic                         first2_r;
  logic                         start3_r;
  logic                         close3_r;
  logic                         close4_r;
  logic                         carry3_r;
  logic signed [   PHASE_W-1:0] phase_r;
  logic signed [   PHASE_W-1:0] delta_r;
  logic signed [  UNWRAP_W-1:0] unwrap_r;
  logic signed [     SUM_W-1:0] sum_r;
  logic        [DMTD_M_MAX-1:0] count_r;
  logic signed [  UNWRAP_W-1:0] average_r;
  logic                         average_valid_r;
  logic        [DMTD_SEQ_W-1:0] seq_r;
  logic        [  PERIOD_W-1:0] ref_period_r;
  logic        [  PERIOD_W-1:0] local_period_r;
  logic                         mismatch_r;
  logic                         local_range_r;
  logic                         pending_r;

  // Pair each reference edge with the latest local edge of the run
  assign go = i_enable && i_ref_edge && !i_local_lost;
  assign first = !run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (go) begin
      run_r <= 1'b1;
    end else if (!i_enable || i_ref_lost || i_local_lost) begin
      run_r <= 1'b0;
    end
  end

  // Scale the wrapped tag difference to 2^-16 cycle. The low k bits of the difference are the
  // wrapped phase in helper cycles, so the shift drops the rest.
  assign tag_difference = i_ref_tag - i_local_tag;

  always_comb begin
    case (i_k)
      5'd10:   phase = tag_difference << 6;
      5'd11:   phase = tag_difference << 5;
      5'd12:   phase = tag_difference << 4;
      5'd13:   phase = tag_difference << 3;
      5'd14:   phase = tag_difference << 2;
      5'd15:   phase = tag_difference << 1;
      default: phase = tag_difference;
    endcase
  end

  assign delta = first ? '0 : phase - phase_r;

  // Stage 1: phase and change per beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= '0;
      delta_r  <= '0;
      first1_r <= 1'b0;
    end else if (go) begin
      phase_r  <= phase;
      delta_r  <= delta;
      first1_r <= first;
    end
  end

  // Stage 2: running phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unwrap_r <= '0;
      first2_r <= 1'b0;
    end else if (valid1_r) begin
      unwrap_r <= first1_r ? UNWRAP_W'(phase_r) : unwrap_r + UNWRAP_W'(delta_r);
      first2_r <= first1_r;
    end
  end

  // Stages 3 and 4: window sum, restarted with every run, in two halves to keep each add short.
  // Stage 4 reads the running phase of the same result, because results are at least two cycles
  // apart.
  assign count_in    = first2_r ? '0 : count_r;
  assign window_mask = DMTD_M_MAX'((9'd1 << i_m) - 9'd1);
  assign addend      = SUM_W'(unwrap_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r    <= '0;
      count_r  <= '0;
      start3_r <= 1'b0;
      close3_r <= 1'b0;
      carry3_r <= 1'b0;
      close4_r <= 1'b0;
    end else begin
      if (valid2_r) begin
        {carry3_r, sum_r[SUM_LOW_W-1:0]} <= (count_in == '0 ? '0 : {1'b0, sum_r[SUM_LOW_W-1:0]}) +
            {1'b0, addend[SUM_LOW_W-1:0]};
        count_r <= count_in == window_mask ? '0 : count_in + 1'b1;
        start3_r <= count_in == '0;
        close3_r <= count_in == window_mask;
      end
      if (valid3_r) begin
        sum_r[SUM_W-1:SUM_LOW_W] <= (start3_r ? '0 : sum_r[SUM_W-1:SUM_LOW_W]) +
            addend[SUM_W-1:SUM_LOW_W] + SUM_HIGH_W'(carry3_r);
        close4_r <= close3_r;
      end
    end
  end

  // Stage 5: average and the beat state of the result
  assign average = UNWRAP_W'(sum_r >>> i_m);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_r       <= '0;
      average_valid_r <= 1'b0;
      seq_r           <= '1;
      ref_period_r    <= '0;
      local_period_r  <= '0;
      mismatch_r      <= 1'b0;
      local_range_r   <= 1'b0;
    end else if (valid4_r) begin
      if (close4_r) begin
        average_r <= average;
      end
      average_valid_r <= close4_r;
      seq_r           <= seq_r + 1'b1;
      ref_period_r    <= i_ref_period;
      local_period_r  <= i_local_period;
      mismatch_r      <= i_ref_outside;
      local_range_r   <= i_local_outside;
    end
  end

  // Move the stages, dropping any step in flight when disabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
    end else begin
      valid1_r <= go;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
    end
  end

  // Offer the latest complete result until the crossing takes it. It is held back while a newer
  // one is in the stages, because stage 1 already holds part of that newer result.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pending_r <= 1'b0;
    end else if (valid4_r) begin
      pending_r <= 1'b1;
    end else if (o_valid && i_ready) begin
      pending_r <= 1'b0;
    end
  end

  assign o_valid                = pending_r && !valid1_r && !valid2_r && !valid3_r && !valid4_r;

  assign o_result.seq           = seq_r;
  assign o_result.phase         = phase_r;
  assign o_result.delta         = DELTA_W'(delta_r);
  assign o_result.average_valid = average_valid_r;
  assign o_result.average       = average_r;
  assign o_result.ref_period    = ref_period_r;
  assign o_result.local_period  = local_period_r;
  assign o_result.mismatch      = mismatch_r;
  assign o_result.local_range   = local_range_r;

`ifndef SYNTHESIS
  // One step at a time in each stage, because reference edges are at least two cycles apart
  property p_stage_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) valid1_r |-> !go;
  endproperty
  a_stage_spacing :
  assert property (p_stage_spacing);

  // The first result of a run has no change
  property p_first_no_delta;
    @(posedge i_clk) disable iff (!i_rst_n) valid1_r && first1_r |-> delta_r == '0;
  endproperty
  a_first_no_delta :
  assert property (p_first_no_delta);

  // The offered result is stable until taken
  property p_offer_stable;
    @(posedge i_clk) disable iff (!i_rst_n || !i_enable) o_valid && !i_ready |=> $stable(
        o_result
    ) || valid1_r;
  endproperty
  a_offer_stable :
  assert property (p_offer_stable);
`endif

endmodule
