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
  localparam logic signed [DELTA_W-1:0] OFFSET_MAX = DELTA_W'(48'sh7FFF_FFFF_FFFF);
  localparam logic signed [DELTA_W-1:0] OFFSET_MIN = -DELTA_W'(49'sh0_8000_0000_0000);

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
  cycle_t                       pps_edge_pre_r;
  logic                         pps_edge_valid_r;
  logic                         enable_blocked_r;

  // Pulse and edge
  logic                         pps_out_r;
  logic        [          31:0] pps_count_r;
  logic                         pulse_stale_r;
  logic        [PPS_FRAC_W-1:0] pps_residual_r;
  cycle_t                       pps_edge_r;

  // Commit in flight
  logic                         commit_second_r;
  logic                         commit_third_r;
  logic                         commit_period_r;
  logic                         commit_floor_r;
  logic signed [   DELTA_W-1:0] commit_delta_r;
  logic        [  TARGET_W-1:0] commit_target_r;
  cycle_t                       commit_horizon_r;
  logic                         commit_fire_r;
  logic signed [   DELTA_W-1:0] commit_span_r;
  logic                         commit_apply_r;
  logic                         commit_refused_r;

  // High-word holding registers
  logic        [          31:0] pps_next_hold_r;
  logic        [PPS_FRAC_W-1:0] pps_frac_hold_r;
  logic        [          31:0] pps_edge_hold_r;

  logic                         is_commit;
  logic                         is_period;
  logic                         commit_first;
  logic        [    SPAN_W-1:0] commit_value;
  logic signed [   DELTA_W-1:0] value_wide;
  logic signed [   DELTA_W-1:0] period_wide;
  logic signed [   DELTA_W-1:0] offset_wide;
  logic signed [   DELTA_W-1:0] stage_delta;
  logic        [          32:0] width_guard_sum;
  logic signed [   DELTA_W-1:0] width_guard;
  cycle_t                       pulse_guard_next;
  logic                         enable_blocked_next;
  logic                         enable_refused;
  logic signed [  MARGIN_W-1:0] target_wide;
  logic        [  TARGET_W-1:0] target_end;
  logic signed [  MARGIN_W-1:0] target_end_wide;
  logic signed [  MARGIN_W-1:0] horizon_end;
  logic signed [  MARGIN_W-1:0] reach;
  logic signed [   DELTA_W-1:0] span_end;
  logic signed [   DELTA_W-1:0] interval_end;
  logic signed [   DELTA_W-1:0] offset_end;
  logic                         pulse_stale_end;
  logic                         reach_in_pulse;
  logic signed [   DELTA_W-1:0] follow;
  logic signed [   DELTA_W-1:0] interval_after;
  logic signed [   DELTA_W-1:0] offset_after;
  logic                         judge_apply;
  logic                         judge_refused;
  logic                         commit_apply_done;
  logic                         commit_defer_done;
  logic                         pps_fire;
  cycle_t                       target_cycle;
  logic                         target_fraction;
  logic        [   CYCLE_W-2:0] carry_one;
  logic        [   CYCLE_W-3:0] carry_two;
  cycle_t                       cycle_plus_one;
  cycle_t                       cycle_plus_two;
  logic                         commit_fire_next;
  logic signed [   DELTA_W-1:0] fire_span;
  cycle_t                       horizon_next;
  logic        [  TARGET_W-1:0] fire_target;
  logic        [  TARGET_W-1:0] fire_target_deferred;
  logic                         enable_start;
  logic                         target_write;

  // Hold a commit for two wait states
  assign is_commit = i_reg_write && (i_reg_addr == ADDR_PPS_PERIOD_HI ||
                                     i_reg_addr == ADDR_PPS_OFFSET_HI);
  assign is_period = i_reg_addr == ADDR_PPS_PERIOD_HI;
  assign o_hold = is_commit && !commit_third_r;
  assign commit_first = i_reg_sel && is_commit && !commit_second_r && !commit_third_r;

  // Judge the PPS register writes
  // A write never completes in the cycle after another one, so the enable refusal is judged a
  // cycle ahead on the counter, pulse and settings of that cycle.
  assign width_guard_sum = {1'b0, pps_width_r} + {1'b0, pps_guard_r};
  assign width_guard = $signed({1'b0, width_guard_sum, 16'h0000});
  assign pulse_guard_next = i_cycle + cycle_t'(pps_guard_r) + cycle_t'(pps_count_r) + 1'b1;
  assign enable_blocked_next = pps_start_r <= horizon_next || period_wide < width_guard ||
      (pps_out_r && pps_count_r != '0 && pps_start_r <= pulse_guard_next);
  assign enable_refused = i_reg_wdata[0] && !pps_en_r && enable_blocked_r;

  always_comb begin
    o_refused = 1'b0;
    if (i_reg_write) begin
      case (i_reg_addr)
        ADDR_PPS_CONTROL: o_refused = enable_refused;
        ADDR_PPS_WIDTH: o_refused = pps_en_r || i_reg_wdata == 32'd0;
        ADDR_PPS_GUARD: o_refused = pps_en_r || i_reg_wdata < PPS_GUARD_MIN;
        ADDR_PPS_PERIOD_HI, ADDR_PPS_OFFSET_HI: o_refused = commit_refused_r;
        default: o_refused = 1'b0;
      endcase
    end
  end

  // Stage the change, the floor test of a new period and the target after an edge
  assign commit_value = {i_reg_wdata[15:0], is_period ? period_shadow_r : offset_shadow_r};
  assign value_wide = is_period ? $signed({2'b00, commit_value}) : DELTA_W'($signed(commit_value));
  assign period_wide = $signed({2'b00, pps_period_r});
  assign offset_wide = DELTA_W'(pps_offset_r);
  assign stage_delta = value_wide - (is_period ? period_wide : '0);

  // Judge the commit in the second access cycle on the state of the completing one
  // Only an edge in this cycle changes that state. It moves the target by the span, which was
  // added in the first access cycle, spends the offset and starts a pulse. The edge and the
  // horizon come from flops loaded a cycle earlier, so neither the cycle counter nor the edge
  // compare lies in front of the margin sum.
  assign target_end = commit_fire_r ? commit_target_r : pps_target_r;
  assign span_end = commit_fire_r ? period_wide : fire_span;
  assign interval_end = commit_fire_r ? fire_span : pps_interval_r;
  assign offset_end = commit_fire_r ? '0 : offset_wide;

  assign target_wide = $signed({2'b00, pps_target_r});
  assign target_end_wide = $signed({2'b00, target_end});
  assign horizon_end = $signed({2'b00, commit_horizon_r, 16'h0000});
  assign reach = target_end_wide + MARGIN_W'(commit_delta_r) - horizon_end;
  assign judge_apply = pps_en_r && target_end_wide > horizon_end && reach > 0;

  assign follow = span_end + commit_delta_r;
  assign interval_after = interval_end + commit_delta_r;
  assign offset_after = offset_end + commit_delta_r;

  // Keep the moved edge clear of a pulse from before the enable
  // Only such a pulse is tested, because the interval test already spaces the edge from a pulse of
  // the running schedule. The count here is one more than in the completing cycle, so a margin above
  // it puts the edge cycle of T + D after w + G + n + 1.
  assign pulse_stale_end = pulse_stale_r && pps_out_r && pps_count_r != '0 && !commit_fire_r;
  assign reach_in_pulse = pulse_stale_end && reach <= $signed(
      {{(MARGIN_W - 48) {1'b0}}, pps_count_r, 16'h0000}
  );

  always_comb begin
    if (judge_apply) begin
      judge_refused = interval_after < width_guard || (commit_period_r && follow < width_guard) ||
          reach_in_pulse;
    end else begin
      judge_refused = follow < width_guard;
      if (!commit_period_r) begin
        judge_refused = judge_refused || !pps_en_r || offset_after > OFFSET_MAX ||
            offset_after < OFFSET_MIN;
      end
    end

    // The pending offset is spent at the next edge, so the period alone must also clear the floor
    judge_refused = judge_refused || commit_floor_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_second_r <= 1'b0;
      commit_third_r <= 1'b0;
      commit_period_r <= 1'b0;
      commit_floor_r <= 1'b0;
      commit_delta_r <= '0;
      commit_target_r <= '0;
      commit_horizon_r <= '0;
      commit_fire_r <= 1'b0;
      commit_span_r <= '0;
      commit_apply_r <= 1'b0;
      commit_refused_r <= 1'b0;
    end else begin
      commit_second_r <= commit_first;
      commit_third_r  <= commit_second_r;
      commit_fire_r   <= commit_fire_next;
      if (commit_first) begin
        commit_period_r  <= is_period;
        commit_floor_r   <= is_period && value_wide < width_guard;
        commit_delta_r   <= stage_delta;
        commit_target_r  <= fire_target;
        commit_horizon_r <= cycle_plus_two + cycle_t'(pps_guard_r);
      end
      if (commit_second_r) begin
        commit_span_r    <= follow;
        commit_apply_r   <= judge_apply;
        commit_refused_r <= judge_refused;
      end
    end
  end

  // Apply the commit in the completing cycle
  // Take it from the stage flags and not from the write strobe, so the late strobe never selects an
  // adder operand. The port holds the commit in that cycle, which the proofs check.
  assign commit_apply_done = commit_third_r && !commit_refused_r && commit_apply_r;
  assign commit_defer_done = commit_third_r && !commit_refused_r && !commit_apply_r;

  // Fire one cycle ahead so the pulse starts on the edge cycle
  assign pps_fire = pps_en_r && pps_edge_valid_r && i_cycle == pps_edge_pre_r;

  // Mark every bit at or above the lowest set bit
  function automatic cycle_t prefix_or(cycle_t value);
    cycle_t prefix;
    prefix = value;
    for (int shift = 1; shift < CYCLE_W; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  // Add one and two to the counter through prefix networks
  // The mapped adders ripple a constant carry through all 64 bits, which left the edge compare and
  // the horizons short of the clock after layout. A bit flips when every bit below it is 1, which
  // six levels of OR find.
  assign carry_one = (CYCLE_W - 1)'(prefix_or(~i_cycle));
  assign carry_two = (CYCLE_W - 2)'(prefix_or({1'b0, ~i_cycle[CYCLE_W-1:1]}));
  assign cycle_plus_one = i_cycle ^ {~carry_one, 1'b1};
  assign cycle_plus_two = {i_cycle[CYCLE_W-1:1] ^ {~carry_two, 1'b1}, i_cycle[0]};

  // Compare the next edge with the next cycle for the commit judge
  // The edge of the next cycle is ceil(T) - 1, so it is the next cycle when the whole cycles of T
  // equal the counter plus one with a fraction, or plus two without one. The target reaches the
  // compares straight from its flops, and its fraction only picks a result. The flop equals
  // pps_fire in both cycles that read it. It leaves out the write strobe, which is late, because
  // no write completes in the cycle before either of them.
  assign target_cycle = pps_target_r[TARGET_W-1:PPS_FRAC_W];
  assign target_fraction = pps_target_r[PPS_FRAC_W-1:0] != '0;
  assign commit_fire_next = pps_en_r && !pps_fire && !commit_apply_done &&
      (target_fraction ? target_cycle == cycle_plus_one : target_cycle == cycle_plus_two);

  // Fold a deferred commit of this cycle into the next target. Both sums are formed in parallel so
  // the commit decision only selects between them.
  assign fire_span = period_wide + offset_wide;
  assign horizon_next = cycle_plus_one + cycle_t'(pps_guard_r);
  assign fire_target = pps_target_r + TARGET_W'(fire_span);
  assign fire_target_deferred = pps_target_r + TARGET_W'(commit_span_r);
  assign enable_start = i_write && i_reg_addr == ADDR_PPS_CONTROL && i_reg_wdata[0] && !pps_en_r;
  assign target_write = pps_fire || commit_apply_done || enable_start;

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
      pps_edge_pre_r <= '0;
      pps_edge_valid_r <= 1'b0;
      enable_blocked_r <= 1'b1;
    end else begin
      pps_edge_pre_r   <= pps_target_r[TARGET_W-1:PPS_FRAC_W] -
          cycle_t'(pps_target_r[PPS_FRAC_W-1:0] == '0);
      pps_edge_valid_r <= !target_write;
      enable_blocked_r <= enable_blocked_next;

      if (pps_fire) begin
        pps_target_r   <= commit_defer_done ? fire_target_deferred : fire_target;
        pps_interval_r <= commit_defer_done ? commit_span_r : fire_span;
        pps_offset_r   <= '0;
      end

      // An applied commit never meets an edge, so the sums of the judge hold the new values
      if (commit_apply_done) begin
        pps_target_r   <= pps_target_r + TARGET_W'(commit_delta_r);
        pps_interval_r <= interval_after;
      end

      if ((commit_apply_done || commit_defer_done) && commit_period_r) begin
        pps_period_r <= commit_value;
      end

      if (commit_defer_done && !commit_period_r && !pps_fire) begin
        pps_offset_r <= SPAN_W'(offset_after);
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
      pulse_stale_r <= 1'b0;
      pps_residual_r <= '0;
      pps_edge_r <= '0;
    end else begin
      if (pps_fire) begin
        pps_out_r <= 1'b1;
        pps_count_r <= pps_width_r - 1'b1;
        pulse_stale_r <= 1'b0;
        pps_residual_r <= PPS_FRAC_W'(-pps_target_r[PPS_FRAC_W-1:0]);
        pps_edge_r <= cycle_plus_one;
      end else if (pps_out_r) begin
        if (pps_count_r == '0) begin
          pps_out_r <= 1'b0;
        end else begin
          pps_count_r <= pps_count_r - 1'b1;
        end
      end

      // Mark a pulse that runs on from before the enable
      if (enable_start) begin
        pulse_stale_r <= 1'b1;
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

`ifndef SYNTHESIS
  // Rules of the completing cycle, for the proofs and the simulation assertions
  cycle_t                     rule_horizon;
  logic signed [MARGIN_W-1:0] rule_horizon_wide;
  logic signed [ DELTA_W-1:0] rule_delta;
  logic signed [ DELTA_W-1:0] rule_follow;
  logic signed [ DELTA_W-1:0] rule_interval;
  logic signed [ DELTA_W-1:0] rule_offset;
  logic signed [MARGIN_W-1:0] rule_reach;
  logic signed [MARGIN_W-1:0] rule_edge;
  logic signed [MARGIN_W-1:0] rule_pulse_guard;
  logic                       rule_floor;
  logic                       rule_apply;
  logic                       rule_in_pulse;
  logic                       rule_refused;
  logic                       rule_blocked;

  assign rule_horizon = i_cycle + cycle_t'(pps_guard_r);
  assign rule_horizon_wide = $signed({2'b00, rule_horizon, 16'h0000});
  assign rule_delta = is_period ? value_wide - period_wide : value_wide;
  assign rule_follow = fire_span + rule_delta;
  assign rule_interval = pps_interval_r + rule_delta;
  assign rule_offset = offset_wide + rule_delta;
  assign rule_reach = target_wide + MARGIN_W'(rule_delta) - rule_horizon_wide;
  assign rule_apply = pps_en_r && target_wide > rule_horizon_wide && rule_reach > 0;
  assign rule_edge = (target_wide + MARGIN_W'(rule_delta) + MARGIN_W'(65535)) >>> PPS_FRAC_W;
  assign rule_pulse_guard = $signed(MARGIN_W'(rule_horizon) + MARGIN_W'(pps_count_r) + 1'b1);
  assign rule_in_pulse = pulse_stale_r && pps_out_r && rule_edge <= rule_pulse_guard;
  assign rule_floor = is_period && value_wide < width_guard;
  assign rule_blocked = pps_start_r <= rule_horizon || period_wide < width_guard ||
      (pps_out_r && pps_start_r <= rule_horizon + cycle_t'(pps_count_r) + 1'b1);

  always_comb begin
    if (rule_apply) begin
      rule_refused = rule_interval < width_guard || (is_period && rule_follow < width_guard) ||
          rule_in_pulse;
    end else begin
      rule_refused = rule_follow < width_guard;
      if (!is_period) begin
        rule_refused = rule_refused || !pps_en_r || rule_offset > OFFSET_MAX ||
            rule_offset < OFFSET_MIN;
      end
    end
    rule_refused = rule_refused || rule_floor;
  end
`endif

`ifdef FORMAL
  logic formal_past_valid = 1'b0;
  logic formal_past_rst_n = 1'b0;
  logic formal_check;
  cycle_t formal_pulse_last;
  logic signed [MARGIN_W-1:0] formal_margin;
  logic [CYCLE_W-1:0] formal_edge_cycle;
  logic signed [MARGIN_W-1:0] formal_fired_end;

  always @(posedge i_clk) begin
    formal_past_valid <= 1'b1;
    formal_past_rst_n <= i_rst_n;
    if (pps_fire) begin
      formal_pulse_last <= i_cycle + cycle_t'(pps_width_r);
    end
  end

  assign formal_check = formal_past_valid && formal_past_rst_n && i_rst_n;
  assign formal_margin = target_wide - rule_horizon_wide;
  assign formal_edge_cycle = pps_target_r[TARGET_W-1:PPS_FRAC_W] +
      cycle_t'(pps_target_r[PPS_FRAC_W-1:0] != '0);
  assign formal_fired_end = target_wide - MARGIN_W'(pps_interval_r) + MARGIN_W'({pps_width_r, 16'h0000});

  // Keep the target far from wrapping
  always @(posedge i_clk) begin
    assume (pps_target_r[TARGET_W-1:TARGET_W-3] == '0);
  end

  // Hold the port through both wait states
  always @(posedge i_clk) begin
    if (formal_check) begin
      assert (!(commit_second_r && commit_third_r));
      assert (!(commit_second_r || commit_third_r) ||
              (i_reg_sel && is_commit && commit_period_r == is_period));
      assert (!commit_third_r || (i_write == !commit_refused_r));
    end
  end

  // Prove a lemma, or take it from its own job
`ifdef FORMAL_LEMMAS_PROVEN
  `define MRL_LEMMA assume
`else
  `define MRL_LEMMA assert
`endif

`ifdef FORMAL_DELTA
  // Stage the change and the floor test
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(!(commit_second_r || commit_third_r) || commit_delta_r == rule_delta);
      `MRL_LEMMA(!(commit_second_r || commit_third_r) || commit_floor_r == rule_floor);
    end
  end
`endif

`ifdef FORMAL_TARGET
  // Stage the target after an edge
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(!commit_second_r || !pps_fire || commit_target_r == fire_target);
    end
  end
`endif

`ifdef FORMAL_SPAN
  // Register the span that follows the target
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(!commit_third_r || commit_span_r == rule_follow);
    end
  end
`endif

`ifdef FORMAL_ENABLE
  // Judge an enable a cycle ahead
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(!i_reg_sel || pps_en_r || enable_blocked_r == rule_blocked);
    end
  end
`endif

`ifdef FORMAL_FIRE
  // Compare the edge a cycle ahead for the judge
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(!(commit_second_r || commit_third_r) || commit_fire_r == pps_fire);
    end
  end
`endif

`ifdef FORMAL_DECISION
  // Judge the commit in the second access cycle
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_LEMMA(pps_guard_r >= PPS_GUARD_MIN && pps_width_r != '0);
      `MRL_LEMMA(!commit_second_r || !pps_en_r || commit_horizon_r == horizon_next);
      `MRL_LEMMA(!commit_third_r || commit_apply_r == rule_apply);
      `MRL_LEMMA(!commit_third_r || commit_refused_r == rule_refused);
    end
  end
`endif

  // Prove the schedule, or take it from its own job
`ifdef FORMAL_SCHEDULE_PROVEN
  `define MRL_SCHEDULE assume
`else
  `define MRL_SCHEDULE assert
`endif

`ifdef FORMAL_SCHEDULE
  // Prove that the schedule never loses an edge and keeps its spans
  always @(posedge i_clk) begin
    if (formal_check) begin
      `MRL_SCHEDULE(!pps_en_r || pps_interval_r >= width_guard);
      `MRL_SCHEDULE(!pps_en_r || fire_span >= width_guard);
      `MRL_SCHEDULE(!pps_en_r || period_wide >= width_guard);
      `MRL_SCHEDULE(!pps_en_r || pps_target_r > {i_cycle, 16'h0000});
      `MRL_SCHEDULE(!pps_en_r || formal_edge_cycle > i_cycle);
      `MRL_SCHEDULE(!pps_edge_valid_r || pps_edge_pre_r == formal_edge_cycle - 1'b1);
      `MRL_SCHEDULE(!pps_en_r || pps_edge_valid_r || formal_edge_cycle > i_cycle + 1'b1);
      `MRL_SCHEDULE(!(pps_fire && commit_apply_done));
    end
  end
`endif

`ifdef FORMAL_PULSE
  // Prove that every edge rises
  // The last cycle of a pulse is kept from the edge on, so no step has to add the count again. The
  // running schedule's own pulse started at the edge of T - I, which is what lets the interval test
  // alone keep the next edge clear of it.
  always @(posedge i_clk) begin
    if (formal_check) begin
      assert (!pps_out_r || formal_pulse_last == i_cycle + cycle_t'(pps_count_r));
      assert (!pps_en_r || !pps_out_r || pulse_stale_r || formal_fired_end > $signed(
          {2'b00, formal_pulse_last, 16'h0000}
      ));
      assert (!pps_en_r || !pps_out_r || pps_target_r > {formal_pulse_last + 1'b1, 16'h0000});
      assert (!pps_fire || !pps_out_r);
    end
  end
`endif
  `undef MRL_LEMMA
  `undef MRL_SCHEDULE

  // Reach an applied commit, a deferred commit and a scheduled edge
  always @(posedge i_clk) begin
    if (formal_past_valid && i_rst_n) begin
      cover (commit_apply_done);
      cover (commit_defer_done && pps_en_r);
      cover (pps_en_r && pps_edge_valid_r);
      cover (commit_defer_done && pps_en_r && formal_margin == '0);
      cover (commit_apply_done && formal_margin == MARGIN_W'(1));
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
    @(posedge i_clk) disable iff (!i_rst_n) !(pps_fire && commit_apply_done);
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

  // Commit staging and decision
  property p_commit_sums_staged;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_second_r || commit_third_r |-> commit_delta_r == rule_delta &&
        commit_floor_r == rule_floor && (!commit_second_r || !pps_fire ||
        commit_target_r == fire_target) && (!commit_third_r || commit_span_r == rule_follow);
  endproperty
  assert property (p_commit_sums_staged);

  property p_commit_judged_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_second_r || commit_third_r |-> commit_fire_r == pps_fire &&
        (!commit_second_r || !pps_en_r || commit_horizon_r == horizon_next);
  endproperty
  assert property (p_commit_judged_ahead);

  property p_commit_decision;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_third_r |-> commit_apply_r == rule_apply && commit_refused_r == rule_refused;
  endproperty
  assert property (p_commit_decision);

  property p_commit_two_waits;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_first |=> i_reg_sel && o_hold ##1 i_reg_sel && !o_hold;
  endproperty
  assert property (p_commit_two_waits);

  property p_commit_with_write;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit_third_r |-> i_reg_sel && is_commit && i_write == !commit_refused_r;
  endproperty
  assert property (p_commit_with_write);

  property p_enable_judged;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_reg_sel && !pps_en_r |-> enable_blocked_r == rule_blocked;
  endproperty
  assert property (p_enable_judged);
`endif
`endif

endmodule
