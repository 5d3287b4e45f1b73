// DDMTD phase detector

module mrl_tts_dmtd
  import mrl_tts_pkg::*;
(
    // core clock and reset
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // helper clock and reset
    input  logic                   i_clk_dmtd,
    input  logic                   i_dmtd_rst_n,
    // reference clock, sampled as data
    input  logic                   i_clk_ref,
    // register port, 0x400 to 0x4FF
    input  tts_reg_req_t           i_reg,
    input  tts_reg_req_t           i_setup,
    output tts_reg_rsp_t           o_rsp,
    // results in the core domain
    output logic                   o_result_valid,
    output tts_dmtd_result_t       o_result,
    output logic                   o_enabled,
    output logic             [4:0] o_k,
    output logic                   o_lost,
    output logic                   o_mismatch,
    output logic                   o_irq_ref_lost,
    output logic                   o_irq_mismatch
);

  localparam int K_W = 5;
  localparam int M_W = 4;
  localparam logic [K_W-1:0] K_RESET = 5'd10;
  localparam logic [GLITCH_W-1:0] GLITCH_RESET = 8'd4;
  localparam int GUARD = 16;
  localparam int GUARD_W = $clog2(GUARD + 1);

  // Core domain
  logic                                ctrl_enable;
  logic             [         K_W-1:0] ctrl_k;
  logic             [         M_W-1:0] ctrl_m;
  logic             [    GLITCH_W-1:0] ctrl_glitch;
  logic                                lost_ref_sync;
  logic                                lost_local_sync;
  logic                                mismatch_sync;
  logic                                local_range_sync;
  logic                                running_sync;
  logic                                run_nxt;
  logic                                run_r;
  logic             [     GUARD_W-1:0] guard_r;
  logic                                started_r;
  logic                                live;
  logic                                lost_ref_level;
  logic                                lost_local_level;
  logic                                mismatch_level;
  logic                                local_range_level;
  logic                                crossing_open;

  // Helper domain
  logic                                run;
  logic                                running_r;
  logic             [         K_W-1:0] k_r;
  logic             [         M_W-1:0] m_r;
  logic             [    GLITCH_W-1:0] glitch_r;
  logic             [DMTD_COUNT_W-1:0] count_r;
  logic             [DMTD_COUNT_W-1:0] run_count_r;
  logic             [    PERIOD_W-1:0] cycles;
  logic             [    PERIOD_W-1:0] lost_limit;
  logic             [    PERIOD_W-1:0] ref_low;
  logic             [    PERIOD_W-1:0] ref_high;
  logic             [    PERIOD_W-1:0] local_low;
  logic             [    PERIOD_W-1:0] local_high;
  logic                                ref_edge;
  logic             [    PERIOD_W-1:0] ref_period;
  logic                                ref_outside;
  logic                                ref_lost;
  logic             [    PERIOD_W-1:0] local_period;
  logic                                local_outside;
  logic                                local_lost;
  logic                                result_valid;
  logic                                result_ready;
  tts_dmtd_result_t                    result;

  // The pairing needs the low bits of the tags and the local lost flag, not the local edge strobe
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [DMTD_COUNT_W-1:0] ref_tag;
  logic             [DMTD_COUNT_W-1:0] local_tag;
  logic                                local_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers
  mrl_tts_dmtd_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg         (i_reg),
      .i_setup       (i_setup),
      .o_rsp         (o_rsp),
      .i_result_valid(o_result_valid),
      .i_result      (o_result),
      .i_lost_ref    (lost_ref_level),
      .i_lost_local  (lost_local_level),
      .i_mismatch    (mismatch_level),
      .i_local_range (local_range_level),
      .o_enable      (ctrl_enable),
      .o_k           (ctrl_k),
      .o_m           (ctrl_m),
      .o_glitch      (ctrl_glitch),
      .o_irq_ref_lost(o_irq_ref_lost),
      .o_irq_mismatch(o_irq_mismatch)
  );

  assign o_enabled = ctrl_enable;
  assign o_k       = ctrl_k;

  // Start a run only after the helper was seen stopped. A disable that is too short for the helper
  // to notice is then held until it does, so the helper starts every run afresh.
  assign run_nxt   = ctrl_enable && (run_r || (!running_sync && guard_r == '0));

  // Distrust a stopped helper for a while after a request is withdrawn
  // A request withdrawn a few cycles after it was raised can already sit in the helper's
  // synchronizer, and the running level of that run reaches the core up to about four helper and
  // three core cycles after the withdrawal. A core reset withdraws a request too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r <= GUARD_W'(GUARD);
    end else if (run_r && !run_nxt) begin
      guard_r <= GUARD_W'(GUARD);
    end else if (guard_r != '0) begin
      guard_r <= guard_r - 1'b1;
    end
  end

  // Take results and flags once the helper is seen running under the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      started_r <= 1'b0;
    end else begin
      run_r     <= run_nxt;
      started_r <= run_nxt && (started_r || running_sync);
    end
  end

  assign live = started_r && ctrl_enable;

  // Bring the run request into the helper domain
  mrl_sync u_run_sync (
      .i_clk  (i_clk_dmtd),
      .i_rst_n(i_dmtd_rst_n),
      .i_async(run_r),
      .o_sync (run)
  );

  // Run once the crossing is empty. A result taken before the helper saw the stop then reaches a
  // core that is not yet taking results, and is dropped there.
  always_ff @(posedge i_clk_dmtd) begin
    if (!i_dmtd_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= run && (running_r || result_ready);
    end
  end

  // Bring the helper's state back to the core. It reads as running from a core reset until the
  // helper is heard, so a refilling synchronizer cannot start a run.
  mrl_sync #(
      .RESET_VALUE(1'b1)
  ) u_running_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(running_r),
      .o_sync (running_sync)
  );

  // Copy the fields while stopped. They cannot change while the core requests a run. A run from a
  // request just withdrawn can copy them as they change, but the core takes no result from it.
  always_ff @(posedge i_clk_dmtd) begin
    if (!i_dmtd_rst_n) begin
      k_r      <= K_RESET;
      m_r      <= '0;
      glitch_r <= GLITCH_RESET;
    end else if (!running_r) begin
      k_r      <= ctrl_k;
      m_r      <= ctrl_m;
      glitch_r <= ctrl_glitch;
    end
  end

  // Helper count, and the count G - 1 cycles back, which is the tag of an edge declared now. Both
  // beats share it, since a run of G samples is G consecutive enabled cycles.
  always_ff @(posedge i_clk_dmtd) begin
    if (!i_dmtd_rst_n) begin
      count_r     <= '0;
      run_count_r <= '0;
    end else if (running_r) begin
      count_r     <= count_r + 1'b1;
      run_count_r <= run_count_r + 1'b1;
    end else begin
      run_count_r <= count_r - DMTD_COUNT_W'(glitch_r) + 1'b1;
    end
  end

  // Period limits, from N = 2^k helper cycles
  assign cycles     = PERIOD_W'(1) << k_r;
  assign lost_limit = (cycles << 1) - 1'b1;
  assign ref_low    = cycles - (cycles >> 4);
  assign ref_high   = cycles + (cycles >> 4);
  assign local_low  = cycles - (cycles >> 2);
  assign local_high = cycles + (cycles >> 1);

  // Beats
  mrl_tts_dmtd_beat u_ref_beat (
      .i_clk        (i_clk_dmtd),
      .i_rst_n      (i_dmtd_rst_n),
      .i_sampled_clk(i_clk_ref),
      .i_enable     (running_r),
      .i_glitch     (glitch_r),
      .i_run_count  (run_count_r),
      .i_lost_limit (lost_limit),
      .i_period_low (ref_low),
      .i_period_high(ref_high),
      .o_edge       (ref_edge),
      .o_tag        (ref_tag),
      .o_period     (ref_period),
      .o_outside    (ref_outside),
      .o_lost       (ref_lost)
  );

  mrl_tts_dmtd_beat u_local_beat (
      .i_clk        (i_clk_dmtd),
      .i_rst_n      (i_dmtd_rst_n),
      .i_sampled_clk(i_clk),
      .i_enable     (running_r),
      .i_glitch     (glitch_r),
      .i_run_count  (run_count_r),
      .i_lost_limit (lost_limit),
      .i_period_low (local_low),
      .i_period_high(local_high),
      .o_edge       (local_edge),
      .o_tag        (local_tag),
      .o_period     (local_period),
      .o_outside    (local_outside),
      .o_lost       (local_lost)
  );

  // Phase and average
  mrl_tts_dmtd_phase u_phase (
      .i_clk          (i_clk_dmtd),
      .i_rst_n        (i_dmtd_rst_n),
      .i_enable       (running_r),
      .i_k            (k_r),
      .i_m            (m_r),
      .i_ref_edge     (ref_edge),
      .i_ref_tag      (ref_tag[PHASE_W-1:0]),
      .i_ref_lost     (ref_lost),
      .i_ref_period   (ref_period),
      .i_ref_outside  (ref_outside),
      .i_local_tag    (local_tag[PHASE_W-1:0]),
      .i_local_lost   (local_lost),
      .i_local_period (local_period),
      .i_local_outside(local_outside),
      .o_valid        (result_valid),
      .i_ready        (result_ready),
      .o_result       (result)
  );

  // Results to the core. The crossing's destination is held in reset until the run has started, so
  // a result in flight at a core reset or a disable is dropped whole.
  assign crossing_open = i_rst_n && live;

  mrl_cdc_handshake #(
      .WIDTH($bits(tts_dmtd_result_t))
  ) u_crossing (
      .i_src_clk  (i_clk_dmtd),
      .i_src_rst_n(i_dmtd_rst_n),
      .i_src_valid(result_valid && running_r),
      .i_src_data (result),
      .o_src_ready(result_ready),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(crossing_open),
      .o_dst_valid(o_result_valid),
      .o_dst_data (o_result)
  );

  // Levels to the core. The lost flags read 1 from a core reset until the helper is heard.
  mrl_sync #(
      .RESET_VALUE(1'b1)
  ) u_lost_ref_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(ref_lost),
      .o_sync (lost_ref_sync)
  );

  mrl_sync #(
      .RESET_VALUE(1'b1)
  ) u_lost_local_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(local_lost),
      .o_sync (lost_local_sync)
  );

  mrl_sync u_mismatch_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(ref_outside),
      .o_sync (mismatch_sync)
  );

  mrl_sync u_local_range_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(local_outside),
      .o_sync (local_range_sync)
  );

  // Show the helper's flags only for the started run, so they read as stopped while disabled
  assign lost_ref_level    = lost_ref_sync || !live;
  assign lost_local_level  = lost_local_sync || !live;
  assign mismatch_level    = mismatch_sync && live;
  assign local_range_level = local_range_sync && live;

  assign o_lost            = lost_ref_level || lost_local_level;
  assign o_mismatch        = mismatch_level;

`ifndef SYNTHESIS
  localparam int FIELDS_W = K_W + M_W + GLITCH_W;

  logic [         7:0] request_count_r;
  logic [FIELDS_W-1:0] request_fields_r;
  logic                previous_run_r;
  logic [         7:0] previous_request_r;
  logic                judged_r;
  logic [FIELDS_W-1:0] judged_fields_r;

  // Number the run requests and keep the fields of each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_count_r <= '0;
    end else if (run_nxt && !run_r) begin
      request_count_r  <= request_count_r + 1'b1;
      request_fields_r <= {ctrl_k, ctrl_m, ctrl_glitch};
    end
  end

  // Read the request straight from the core, as the copy reads the fields, so that both see it at
  // the same helper edge.
  always_ff @(posedge i_clk_dmtd) begin
    if (!i_dmtd_rst_n) begin
      previous_run_r <= 1'b0;
    end else begin
      previous_run_r <= run_r;
    end
    previous_request_r <= request_count_r;
  end

  // Judge a run whose start edge and the edge before it both see one unbroken request, because the
  // fields cannot change while a request is up. A run started from a request that a disable or a
  // core reset has withdrawn is not judged. The judgement loads with the copy at the start edge, so
  // the assertions see it from the first running cycle.
  always_ff @(posedge i_clk_dmtd) begin
    if (!running_r) begin
      judged_r        <= run_r && previous_run_r && request_count_r == previous_request_r;
      judged_fields_r <= request_fields_r;
    end
  end

  // A result reaches the core at most once per beat
  property p_result_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid;
  endproperty
  a_result_spacing :
  assert property (p_result_spacing);

  // The shared tag count trails the helper count by G - 1 in a judged run
  property p_run_count;
    @(posedge i_clk_dmtd) disable iff (!i_dmtd_rst_n) running_r && $past(
        running_r
    ) && judged_r |-> run_count_r == count_r - DMTD_COUNT_W'(glitch_r) + 1'b1;
  endproperty
  a_run_count :
  assert property (p_run_count);

  // The copy holds while running, and a judged start keeps the copy before it
  property p_fields_held;
    @(posedge i_clk_dmtd) disable iff (!i_dmtd_rst_n) running_r && ($past(
        running_r
    ) || judged_r) |-> $stable(
        {k_r, m_r, glitch_r}
    );
  endproperty
  a_fields_held :
  assert property (p_fields_held);

  // The copy of a judged run holds the fields of its request
  property p_fields_copied;
    @(posedge i_clk_dmtd) disable iff (!i_dmtd_rst_n) $rose(
        running_r
    ) && judged_r |-> {k_r, m_r, glitch_r} == judged_fields_r;
  endproperty
  a_fields_copied :
  assert property (p_fields_copied);

  // A run is asked for only after the helper was seen stopped, and not soon after a withdrawal
  property p_run_after_stop;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        run_r
    ) |-> $past(
        !running_sync && guard_r == '0
    );
  endproperty
  a_run_after_stop :
  assert property (p_run_after_stop);

  // A withdrawn request loads the guard
  property p_guard_on_withdrawal;
    @(posedge i_clk) disable iff (!i_rst_n) $fell(
        run_r
    ) |-> guard_r == GUARD_W'(GUARD);
  endproperty
  a_guard_on_withdrawal :
  assert property (p_guard_on_withdrawal);

  // A request is raised only when nothing of a withdrawn run is left in either direction
  // The request synchronizer and the running level belong to the helper domain and are sampled here
  // on the core clock. None of them should change near a raise, so the sampling edge does not
  // matter.
  property p_run_after_round_trip;
    @(posedge i_clk) disable iff (!i_rst_n) run_nxt && !run_r |->
        u_run_sync.stage_r == '0 && !running_r && u_running_sync.stage_r == '0;
  endproperty
  a_run_after_round_trip :
  assert property (p_run_after_round_trip);

  // Results are taken only during a run that was asked for
  property p_started_in_run;
    @(posedge i_clk) disable iff (!i_rst_n) started_r |-> run_r;
  endproperty
  a_started_in_run :
  assert property (p_started_in_run);

  // The helper runs only with an empty crossing behind it
  property p_running_after_idle;
    @(posedge i_clk_dmtd) disable iff (!i_dmtd_rst_n) $rose(
        running_r
    ) |-> $past(
        result_ready
    );
  endproperty
  a_running_after_idle :
  assert property (p_running_after_idle);
`endif

endmodule
