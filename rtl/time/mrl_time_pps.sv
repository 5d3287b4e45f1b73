// PPS schedule, pulse and residual

module mrl_time_pps
  import mrl_pkg::*;
  import mrl_time_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  cycle_t        i_cycle,
    output logic          o_pps,
    output logic          o_pps_edge,
    // register access, judged by mrl_time
    input  logic          i_reg_sel,
    input  logic          i_reg_write,
    input  logic   [11:0] i_reg_addr,
    input  logic   [31:0] i_reg_wdata,
    input  logic          i_write,
    input  logic          i_read,
    output logic          o_hold,
    output logic          o_refused,
    output logic   [31:0] o_rdata
);

  localparam logic [31:0] PPS_WIDTH_RESET = 32'd8_184_000;
  localparam logic [31:0] PPS_GUARD_RESET = 32'd81_840;
  localparam logic [31:0] PPS_GUARD_MIN = 32'd16;
  localparam logic [SPAN_W-1:0] PPS_PERIOD_RESET = 48'h04E0_C780_0000;

  // PPS schedule
  logic                         pps_en_r;
  logic        [          31:0] pps_width_r;
  logic        [          31:0] pps_guard_r;
  logic        [   CYCLE_W-1:0] pps_start_r;
  logic        [    SPAN_W-1:0] pps_period_r;
  logic signed [    SPAN_W-1:0] pps_offset_r;
  logic        [          31:0] period_shadow_r;
  logic        [          31:0] offset_shadow_r;
  logic        [  TARGET_W-1:0] pps_target_r;
  logic signed [   DELTA_W-1:0] pps_interval_r;
  cycle_t                       pps_horizon_r;
  logic signed [  MARGIN_W-1:0] pps_margin_r;
  cycle_t                       pps_edge_pre_r;
  logic                         pps_edge_valid_r;

  // Pulse and edge
  logic                         pps_out_r;
  logic        [          31:0] pps_count_r;
  logic        [PPS_FRAC_W-1:0] pps_residual_r;
  cycle_t                       pps_edge_r;

  // Commit in flight
  logic                         commit_second_r;
  logic                         commit_period_r;
  logic signed [   DELTA_W-1:0] commit_delta_r;
  logic        [    SPAN_W-1:0] commit_period_value_r;
  logic signed [   DELTA_W-1:0] commit_follow_r;
  logic signed [   DELTA_W-1:0] commit_follow_deferred_r;
  logic signed [   DELTA_W-1:0] commit_offset_after_r;

  // High-word holding registers
  logic        [          31:0] pps_next_hold_r;
  logic        [PPS_FRAC_W-1:0] pps_frac_hold_r;
  logic        [          31:0] pps_edge_hold_r;

  logic                         is_commit;
  logic                         commit_first;
  logic        [    SPAN_W-1:0] commit_value;
  logic signed [   DELTA_W-1:0] stage_delta;
  logic signed [   DELTA_W-1:0] stage_change;
  logic signed [   DELTA_W-1:0] offset_next;
  logic signed [   DELTA_W-1:0] span_next;
  logic signed [   DELTA_W-1:0] stage_follow;
  logic signed [   DELTA_W-1:0] stage_follow_deferred;
  logic signed [   DELTA_W-1:0] stage_offset_after;
  logic        [          32:0] width_guard_sum;
  logic signed [   DELTA_W-1:0] width_guard;
  cycle_t                       pulse_end_guard;
  logic                         enable_refused;
  logic signed [   DELTA_W-1:0] period_wide;
  logic signed [   DELTA_W-1:0] offset_wide;
  logic        [  TARGET_W-1:0] candidate_target;
  logic signed [  MARGIN_W-1:0] margin_after;
  logic                         commit_immediate;
  logic                         commit_in_pulse;
  logic signed [   DELTA_W-1:0] interval_after;
  logic signed [   DELTA_W-1:0] follow_immediate;
  logic signed [   DELTA_W-1:0] offset_after;
  logic signed [   DELTA_W-1:0] follow_deferred;
  logic                         commit_refused;
  logic                         commit_deferred_done;
  logic                         commit_immediate_done;
  logic                         pps_fire;
  logic signed [   DELTA_W-1:0] fire_span;
  cycle_t                       horizon_next;
  logic        [  TARGET_W-1:0] fire_target;
  logic        [  TARGET_W-1:0] fire_target_deferred;
  logic                         target_write;

  // Hold a commit for one wait state
  assign is_commit = i_reg_write && (i_reg_addr == ADDR_PPS_PERIOD_HI ||
                                     i_reg_addr == ADDR_PPS_OFFSET_HI);
  assign o_hold = is_commit && !commit_second_r;

  // Judge the PPS register writes
  assign width_guard_sum = {1'b0, pps_width_r} + {1'b0, pps_guard_r};
  assign width_guard = $signed({1'b0, width_guard_sum, 16'h0000});
  assign pulse_end_guard = pps_horizon_r + cycle_t'(pps_count_r) + 1'b1;
  assign enable_refused = i_reg_wdata[0] && !pps_en_r && (pps_start_r <= pps_horizon_r || $signed(
      {2'b00, pps_period_r}
  ) < width_guard || (pps_out_r && pps_start_r <= pulse_end_guard));

  always_comb begin
    o_refused = 1'b0;
    if (i_reg_write) begin
      case (i_reg_addr)
        ADDR_PPS_CONTROL: o_refused = enable_refused;
        ADDR_PPS_WIDTH: o_refused = pps_en_r || i_reg_wdata == 32'd0;
        ADDR_PPS_GUARD: o_refused = pps_en_r || i_reg_wdata < PPS_GUARD_MIN;
        ADDR_PPS_PERIOD_HI, ADDR_PPS_OFFSET_HI: o_refused = commit_refused;
        default: o_refused = 1'b0;
      endcase
    end
  end

  // Stage the commit change in the first access cycle
  assign commit_value = {
    i_reg_wdata[15:0], (i_reg_addr == ADDR_PPS_PERIOD_HI) ? period_shadow_r : offset_shadow_r
  };

  assign commit_first = i_reg_sel && is_commit && !commit_second_r;
  assign stage_delta = (i_reg_addr == ADDR_PPS_PERIOD_HI) ? $signed(
      {2'b00, commit_value}
  ) - $signed(
      {2'b00, pps_period_r}
  ) : DELTA_W'($signed(
      commit_value
  ));

  // Form the period and offset sums of the completing cycle ahead of it
  // Only an edge can change the offset at the end of the first access cycle, so the sums take the
  // offset that follows it. This keeps the refusal, which leaves through o_pslverr, one compare deep.
  assign stage_change = DELTA_W'($signed(commit_value));
  assign offset_next = pps_fire ? '0 : offset_wide;
  assign span_next = pps_fire ? period_wide : fire_span;
  assign stage_follow = (i_reg_addr == ADDR_PPS_PERIOD_HI) ? $signed(
      {2'b00, commit_value}
  ) + offset_next : span_next;
  assign stage_follow_deferred = (i_reg_addr == ADDR_PPS_PERIOD_HI) ?
      stage_follow : span_next + stage_change;
  assign stage_offset_after = offset_next + stage_change;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_second_r <= 1'b0;
      commit_period_r <= 1'b0;
      commit_delta_r <= '0;
      commit_period_value_r <= '0;
      commit_follow_r <= '0;
      commit_follow_deferred_r <= '0;
      commit_offset_after_r <= '0;
    end else begin
      commit_second_r <= commit_first;
      if (commit_first) begin
        commit_period_r <= i_reg_addr == ADDR_PPS_PERIOD_HI;
        commit_period_value_r <= commit_value;
        commit_delta_r <= stage_delta;
        commit_follow_r <= stage_follow;
        commit_follow_deferred_r <= stage_follow_deferred;
        commit_offset_after_r <= stage_offset_after;
      end
    end
  end

  // Judge the commit against the guard in the completing cycle
  assign period_wide = $signed({2'b00, pps_period_r});
  assign offset_wide = DELTA_W'(pps_offset_r);
  // Judge against the margin of T over the horizon, registered in the first access cycle. Only an
  // edge can move T at the end of that cycle, so both cases are covered.
  assign candidate_target = pps_target_r + TARGET_W'(commit_delta_r);
  assign margin_after = pps_margin_r + MARGIN_W'(commit_delta_r);
  assign commit_immediate = pps_en_r && pps_margin_r > 0 && margin_after > 0;

  // Keep the moved edge clear of a pulse left over from before a re-enable
  assign commit_in_pulse = pps_out_r && margin_after < $signed(
      {2'b00, cycle_t'(pps_count_r) + cycle_t'(2), 16'h0000}
  );
  assign interval_after = pps_interval_r + commit_delta_r;
  assign follow_immediate = commit_follow_r;
  assign offset_after = commit_offset_after_r;
  assign follow_deferred = commit_follow_deferred_r;

  always_comb begin
    if (commit_immediate) begin
      commit_refused = interval_after < width_guard || follow_immediate < width_guard ||
          commit_in_pulse;
    end else begin
      commit_refused = follow_deferred < width_guard;
      if (!commit_period_r) begin
        commit_refused = commit_refused || !pps_en_r ||
            offset_after > DELTA_W'(48'sh7FFF_FFFF_FFFF) ||
            offset_after < -DELTA_W'(49'sh0_8000_0000_0000);
      end
    end

    // The pending offset is spent at the next edge, so the period alone must also clear the floor
    if (commit_period_r && $signed({2'b00, commit_period_value_r}) < width_guard) begin
      commit_refused = 1'b1;
    end
  end

  assign commit_deferred_done = i_write && is_commit && !commit_immediate;
  assign commit_immediate_done = i_write && is_commit && commit_immediate;

  // Fire one cycle ahead so the pulse starts on the edge cycle
  assign pps_fire = pps_en_r && pps_edge_valid_r && i_cycle == pps_edge_pre_r;

  // Fold a deferred commit of this cycle into the next target. Both sums are formed in parallel so
  // the commit decision only selects between them.
  assign fire_span = period_wide + offset_wide;
  assign horizon_next = i_cycle + 1'b1 + cycle_t'(pps_guard_r);
  assign fire_target = pps_target_r + TARGET_W'(fire_span);
  assign fire_target_deferred = pps_target_r + TARGET_W'(follow_deferred);
  assign target_write = pps_fire || commit_immediate_done ||
      (i_write && i_reg_addr == ADDR_PPS_CONTROL && i_reg_wdata[0] && !pps_en_r);

  // Schedule the PPS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_en_r <= 1'b0;
      pps_width_r <= PPS_WIDTH_RESET;
      pps_guard_r <= PPS_GUARD_RESET;
      pps_start_r <= '0;
      pps_period_r <= PPS_PERIOD_RESET;
      pps_offset_r <= '0;
      period_shadow_r <= '0;
      offset_shadow_r <= '0;
      pps_target_r <= '0;
      pps_interval_r <= '0;
      pps_horizon_r <= '0;
      pps_margin_r <= '0;
      pps_edge_pre_r <= '0;
      pps_edge_valid_r <= 1'b0;
    end else begin
      pps_horizon_r <= horizon_next;
      pps_margin_r <= $signed(
          {2'b00, pps_fire ? fire_target : pps_target_r}
      ) - $signed(
          {2'b00, horizon_next, 16'h0000}
      );
      pps_edge_pre_r <= pps_target_r[TARGET_W-1:PPS_FRAC_W] -
          cycle_t'(pps_target_r[PPS_FRAC_W-1:0] == '0);
      pps_edge_valid_r <= !target_write;

      if (pps_fire) begin
        pps_target_r   <= commit_deferred_done ? fire_target_deferred : fire_target;
        pps_interval_r <= commit_deferred_done ? follow_deferred : fire_span;
        pps_offset_r   <= '0;
      end

      if (commit_immediate_done) begin
        pps_target_r   <= candidate_target;
        pps_interval_r <= interval_after;
      end

      if (i_write) begin
        case (i_reg_addr)
          ADDR_PPS_CONTROL: begin
            if (!i_reg_wdata[0]) begin
              pps_en_r <= 1'b0;
            end else if (!pps_en_r) begin
              pps_en_r <= 1'b1;
              pps_target_r <= {pps_start_r, 16'h0000};
              pps_interval_r <= period_wide;
              pps_offset_r <= '0;
            end
          end
          ADDR_PPS_WIDTH:     pps_width_r <= i_reg_wdata;
          ADDR_PPS_GUARD:     pps_guard_r <= i_reg_wdata;
          ADDR_PPS_START_LO:  pps_start_r[31:0] <= i_reg_wdata;
          ADDR_PPS_START_HI:  pps_start_r[63:32] <= i_reg_wdata;
          ADDR_PPS_PERIOD_LO: period_shadow_r <= i_reg_wdata;
          ADDR_PPS_OFFSET_LO: offset_shadow_r <= i_reg_wdata;
          ADDR_PPS_PERIOD_HI: pps_period_r <= commit_period_value_r;
          ADDR_PPS_OFFSET_HI: begin
            if (!commit_immediate && !pps_fire) begin
              pps_offset_r <= SPAN_W'(offset_after);
            end
          end
          default:            ;
        endcase
      end
    end
  end

  // Drive the pulse and latch the edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_out_r <= 1'b0;
      pps_count_r <= '0;
      pps_residual_r <= '0;
      pps_edge_r <= '0;
    end else begin
      if (pps_fire) begin
        pps_out_r <= 1'b1;
        pps_count_r <= pps_width_r - 1'b1;
        pps_residual_r <= PPS_FRAC_W'(-pps_target_r[PPS_FRAC_W-1:0]);
        pps_edge_r <= i_cycle + 1'b1;
      end else if (pps_out_r) begin
        if (pps_count_r == '0) begin
          pps_out_r <= 1'b0;
        end else begin
          pps_count_r <= pps_count_r - 1'b1;
        end
      end
    end
  end

  assign o_pps = pps_out_r && i_rst_n;
  assign o_pps_edge = pps_fire;

  // Latch high words on low-word reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_next_hold_r <= '0;
      pps_frac_hold_r <= '0;
      pps_edge_hold_r <= '0;
    end else if (i_read) begin
      case (i_reg_addr)
        ADDR_PPS_NEXT_LO: begin
          pps_next_hold_r <= pps_target_r[TARGET_W-1:PPS_FRAC_W+32];
          pps_frac_hold_r <= pps_target_r[PPS_FRAC_W-1:0];
        end
        ADDR_PPS_EDGE_LO: pps_edge_hold_r <= pps_edge_r[63:32];
        default:          ;
      endcase
    end
  end

  // Return read data
  always_comb begin
    case (i_reg_addr)
      ADDR_PPS_CONTROL:   o_rdata = {31'h0, pps_en_r};
      ADDR_PPS_STATUS:    o_rdata = {30'h0, pps_en_r && pps_edge_valid_r, pps_out_r};
      ADDR_PPS_WIDTH:     o_rdata = pps_width_r;
      ADDR_PPS_GUARD:     o_rdata = pps_guard_r;
      ADDR_PPS_START_LO:  o_rdata = pps_start_r[31:0];
      ADDR_PPS_START_HI:  o_rdata = pps_start_r[63:32];
      ADDR_PPS_PERIOD_LO: o_rdata = pps_period_r[31:0];
      ADDR_PPS_PERIOD_HI: o_rdata = {16'h0, pps_period_r[47:32]};
      ADDR_PPS_OFFSET_LO: o_rdata = pps_offset_r[31:0];
      ADDR_PPS_OFFSET_HI: o_rdata = {16'h0, pps_offset_r[47:32]};
      ADDR_PPS_NEXT_FRAC: o_rdata = {16'h0, pps_frac_hold_r};
      ADDR_PPS_NEXT_LO:   o_rdata = pps_target_r[PPS_FRAC_W+31:PPS_FRAC_W];
      ADDR_PPS_NEXT_HI:   o_rdata = pps_next_hold_r;
      ADDR_PPS_EDGE_LO:   o_rdata = pps_edge_r[31:0];
      ADDR_PPS_EDGE_HI:   o_rdata = pps_edge_hold_r;
      ADDR_PPS_RESIDUAL:  o_rdata = {16'h0, pps_residual_r};
      default:            o_rdata = '0;
    endcase
  end

`ifdef FORMAL
  logic formal_past_valid = 1'b0;
  logic [CYCLE_W-1:0] formal_edge_cycle;

  always @(posedge i_clk) begin
    formal_past_valid <= 1'b1;
  end

  assign formal_edge_cycle = pps_target_r[TARGET_W-1:PPS_FRAC_W] +
      cycle_t'(pps_target_r[PPS_FRAC_W-1:0] != '0);

  // Keep the target far from wrapping
  always @(posedge i_clk) begin
    assume (pps_target_r[TARGET_W-1:TARGET_W-3] == '0);
  end

  // Prove that the schedule never loses or crowds an edge
  always @(posedge i_clk) begin
    if (formal_past_valid && $past(i_rst_n) && i_rst_n) begin
      assert (pps_guard_r >= PPS_GUARD_MIN && pps_width_r != '0);
      assert (!pps_en_r || pps_interval_r >= width_guard);
      assert (!pps_en_r || fire_span >= width_guard);
      assert (!pps_en_r || period_wide >= width_guard);
      assert (!pps_en_r || pps_target_r > {i_cycle, 16'h0000});
      assert (!pps_en_r || formal_edge_cycle > i_cycle);
      assert (!pps_edge_valid_r || pps_edge_pre_r == formal_edge_cycle - 1'b1);
      assert (!pps_en_r || pps_edge_valid_r || formal_edge_cycle > i_cycle + 1'b1);
      assert (pps_horizon_r == i_cycle + cycle_t'(pps_guard_r) || !pps_en_r);
      assert (!commit_second_r || !pps_en_r || pps_margin_r == $signed(
          {2'b00, pps_target_r}
      ) - $signed(
          {2'b00, pps_horizon_r, 16'h0000}
      ));
      assert (!(pps_fire && commit_immediate_done));
      assert (!pps_en_r || !pps_out_r || formal_edge_cycle > i_cycle + cycle_t'(pps_count_r) + 1'b1);
      assert (!pps_fire || !pps_out_r);
      assert (!commit_second_r || commit_follow_r == (commit_period_r ? $signed(
          {2'b00, commit_period_value_r}
      ) + offset_wide : period_wide + offset_wide));
      assert (!commit_second_r || commit_period_r ||
              commit_offset_after_r == offset_wide + commit_delta_r);
      assert (!commit_second_r || commit_follow_deferred_r == (commit_period_r ?
          commit_follow_r : period_wide + commit_offset_after_r));
    end
  end

  // Reach an applied commit, a deferred commit and a scheduled edge
  always @(posedge i_clk) begin
    if (formal_past_valid && i_rst_n) begin
      cover (commit_immediate_done);
      cover (commit_deferred_done && pps_en_r);
      cover (pps_en_r && pps_edge_valid_r);
      cover (commit_deferred_done && pps_en_r && pps_margin_r == '0);
      cover (commit_immediate_done && pps_margin_r == MARGIN_W'(1));
    end
  end

`ifdef FORMAL_EDGE
  // Reach an edge in its own job, because the guard puts it at least 17 cycles after the enable
  always @(posedge i_clk) begin
    if (formal_past_valid && i_rst_n) begin
      cover (pps_fire);
    end
  end
`endif
`else
`ifndef SYNTHESIS
  // PPS invariants
  property p_pps_interval_floor;
    @(posedge i_clk) disable iff (!i_rst_n) pps_en_r |-> pps_interval_r >= width_guard;
  endproperty
  assert property (p_pps_interval_floor);

  property p_pps_period_floor;
    @(posedge i_clk) disable iff (!i_rst_n)
      pps_en_r |-> period_wide >= width_guard && fire_span >= width_guard;
  endproperty
  assert property (p_pps_period_floor);

  property p_pps_target_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) pps_en_r |-> pps_target_r > {i_cycle, 16'h0000};
  endproperty
  assert property (p_pps_target_ahead);

  property p_pps_fire_not_late;
    @(posedge i_clk) disable iff (!i_rst_n)
      pps_en_r && pps_edge_valid_r |-> pps_edge_pre_r >= i_cycle;
  endproperty
  assert property (p_pps_fire_not_late);

  property p_pps_no_commit_clash;
    @(posedge i_clk) disable iff (!i_rst_n) !(pps_fire && commit_immediate_done);
  endproperty
  assert property (p_pps_no_commit_clash);

  property p_pps_pulse_clear;
    @(posedge i_clk) disable iff (!i_rst_n)
      pps_en_r && pps_out_r |-> pps_edge_pre_r > i_cycle + cycle_t'(pps_count_r) || !pps_edge_valid_r;
  endproperty
  assert property (p_pps_pulse_clear);

  property p_pps_edge_rises;
    @(posedge i_clk) disable iff (!i_rst_n) pps_fire |-> !pps_out_r;
  endproperty
  assert property (p_pps_edge_rises);

  property p_pps_pulse_width;
    @(posedge i_clk) disable iff (!i_rst_n) pps_fire |=> o_pps;
  endproperty
  assert property (p_pps_pulse_width);

  property p_commit_sums_staged;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_second_r |-> commit_follow_r == (commit_period_r ? $signed(
        {2'b00, commit_period_value_r}
    ) + offset_wide : period_wide + offset_wide) &&
        (commit_period_r || commit_offset_after_r == offset_wide + commit_delta_r) &&
        commit_follow_deferred_r ==
        (commit_period_r ? commit_follow_r : period_wide + commit_offset_after_r);
  endproperty
  assert property (p_commit_sums_staged);

  property p_commit_one_wait;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_sel && o_hold |=> i_reg_sel && !o_hold;
  endproperty
  assert property (p_commit_one_wait);
`endif
`endif

endmodule
