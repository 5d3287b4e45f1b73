// Cross-correlation check

module mrl_acq_xcorr
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_abort,
    input  logic        [    GUARD_W-1:0] i_guard_steps,
    input  logic        [   MARGIN_W-1:0] i_margin,
    input  logic        [  PRN_COUNT-1:0] i_refined,
    input  logic                          i_pipeline_idle,
    output logic                          o_done,
    output logic                          o_busy,
    // jobs
    output logic                          o_job_valid,
    output acq_tag_t                      o_job,
    input  logic                          i_job_ready,
    // replica cells
    input  logic                          i_cell_valid,
    input  acq_tag_t                      i_cell_tag,
    input  logic        [ACQ_INDEX_W-1:0] i_peak_index,
    input  logic        [    POWER_W-1:0] i_peak,
    input  logic        [ EXPONENT_W-1:0] i_exponent,
    // result table
    output logic        [      PRN_W-1:0] o_issue_peek_prn,
    input  logic signed [     FREQ_W-1:0] i_issue_frequency,
    output logic        [      PRN_W-1:0] o_peek_prn,
    input  logic                          i_peek_ready,
    input  acq_result_t                   i_peek,
    output logic                          o_write,
    output logic        [      PRN_W-1:0] o_write_prn,
    output acq_result_t                   o_write_entry
);

  localparam int MANTISSA_W = 16;
  localparam int SCALE_W = 7;
  localparam int COMPARE_W = 144;
  localparam int WIDE_W = 48;
  localparam int DRAIN_CYCLES = 32;

  typedef enum logic [2:0] {
    X_IDLE,
    X_STRONGEST,
    X_GUARD,
    X_ISSUE,
    X_WAIT,
    X_SWEEP,
    X_DONE
  } state_e;

  typedef enum logic [2:0] {
    C_IDLE,
    C_NORMALIZE,
    C_PRODUCT,
    C_MARGIN,
    C_COMPARE,
    C_WRITE
  } check_e;

  state_e                                  state_r;
  check_e                                  check_r;
  logic        [                PRN_W-1:0] scan_r;
  logic                                    scan_last;
  logic                                    scanning;
  logic                                    scan_step;

  // The entry read for a scan step arrives two cycles later
  logic        [                      1:0] scan_take_r;
  state_e                                  scan_state_r      [2];
  logic        [                PRN_W-1:0] scan_prn_r        [2];
  logic        [                PRN_W-1:0] peek_prn_r;
  logic        [                      1:0] peek_fresh_r;
  logic                                    guard_pending;
  logic                                    strongest_take;
  logic                                    guard_take;
  logic                                    sweep_take;

  // The two strongest detected PRNs, their scale cells and the PRNs they may have leaked into
  logic        [                      1:0] strong_valid_r;
  logic        [                PRN_W-1:0] strong_prn_r      [2];
  logic        [              POWER_W-1:0] strong_peak_r     [2];
  logic        [           EXPONENT_W-1:0] strong_exponent_r [2];
  logic        [          ACQ_INDEX_W-1:0] strong_phase_r    [2];
  logic signed [               FREQ_W-1:0] strong_freq_r     [2];
  logic        [              POWER_W-1:0] scale_peak_r      [2];
  logic        [           EXPONENT_W-1:0] scale_exponent_r  [2];
  logic        [            PRN_COUNT-1:0] check_mask_r      [2];
  logic        [            PRN_COUNT-1:0] any_check;

  // Issue walk: scale cells first, then the code and replicas of each checked PRN
  logic                                    scale_phase_r;
  logic                                    slot_r;
  logic        [                      1:0] step_r;
  logic        [                PRN_W-1:0] prn_r;
  logic                                    job_fire;
  logic                                    issue_done_r;
  logic                                    next_found;
  logic        [                PRN_W-1:0] next_prn;
  logic        [                      7:0] outstanding_r;
  logic        [                      5:0] drain_count_r;

  // Leak decision
  // The replica cell needs only its PRN pair and kind from the tag
  /* verilator lint_off UNUSEDSIGNAL */
  acq_tag_t                                cell_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          ACQ_INDEX_W-1:0] cell_index_r;
  logic        [              POWER_W-1:0] cell_peak_r;
  logic        [           EXPONENT_W-1:0] cell_exponent_r;
  logic                                    cell_pending_r;
  logic                                    cell_slot;
  logic        [          ACQ_INDEX_W-1:0] predicted;
  logic        [          ACQ_INDEX_W-1:0] distance;
  logic                                    phase_match_r;
  logic signed [             MANTISSA_W:0] weak_mantissa_r;
  logic signed [             MANTISSA_W:0] scale_mantissa_r;
  logic signed [             MANTISSA_W:0] strong_mantissa_r;
  logic signed [             MANTISSA_W:0] leak_mantissa_r;
  logic        [              SCALE_W-1:0] left_exponent_r;
  logic        [              SCALE_W-1:0] right_exponent_r;
  logic signed [         2*MANTISSA_W+1:0] left_product;
  logic signed [         2*MANTISSA_W+1:0] right_product;
  logic signed [2*MANTISSA_W+MARGIN_W+2:0] margin_product;
  logic        [                      2:0] wait_r;
  logic        [   MANTISSA_W+SCALE_W-1:0] weak_norm;
  logic        [   MANTISSA_W+SCALE_W-1:0] scale_norm;
  logic        [   MANTISSA_W+SCALE_W-1:0] strong_norm;
  logic        [   MANTISSA_W+SCALE_W-1:0] leak_norm;
  logic                                    demote_r;
  logic                                    cell_retired;

  // Compare two powers on a common exponent
  function automatic logic stronger(logic [POWER_W-1:0] a, logic [SCALE_W-1:0] a_exponent,
                                    logic [POWER_W-1:0] b, logic [SCALE_W-1:0] b_exponent);
    logic [COMPARE_W-1:0] wide_a;
    logic [COMPARE_W-1:0] wide_b;
    wide_a = COMPARE_W'(a);
    wide_b = COMPARE_W'(b);
    if (a_exponent >= b_exponent) begin
      wide_a = wide_a << (a_exponent - b_exponent);
    end else begin
      wide_b = wide_b << (b_exponent - a_exponent);
    end
    return wide_a > wide_b;
  endfunction

  // True when a * 2^a_exponent <= b * 2^b_exponent
  function automatic logic at_most(logic [WIDE_W-1:0] a, logic [SCALE_W-1:0] a_exponent,
                                   logic [WIDE_W-1:0] b, logic [SCALE_W-1:0] b_exponent);
    logic [COMPARE_W-1:0] wide_a;
    logic [COMPARE_W-1:0] wide_b;
    wide_a = COMPARE_W'(a);
    wide_b = COMPARE_W'(b);
    if (a_exponent >= b_exponent) begin
      wide_a = a_exponent - b_exponent > SCALE_W'(COMPARE_W - WIDE_W) ? {COMPARE_W{a != '0}}
          : wide_a << (a_exponent - b_exponent);
    end else begin
      wide_b = b_exponent - a_exponent > SCALE_W'(COMPARE_W - WIDE_W) ? {COMPARE_W{b != '0}}
          : wide_b << (b_exponent - a_exponent);
    end
    return wide_a <= wide_b;
  endfunction

  // Keep the top 16 bits of a power and count the dropped bits
  function automatic logic [MANTISSA_W+SCALE_W-1:0] normalize(logic [POWER_W-1:0] value);
    logic [SCALE_W-1:0] drop;
    drop = '0;
    for (int bit_index = POWER_W - 1; bit_index >= MANTISSA_W; bit_index--) begin
      if (value[bit_index] && drop == '0) begin
        drop = SCALE_W'(bit_index - MANTISSA_W + 1);
      end
    end
    return {MANTISSA_W'(value >> drop), drop};
  endfunction

  // Scan the table once per pass
  assign scan_last  = scan_r == PRN_W'(PRN_COUNT - 1);
  assign scanning   = state_r == X_STRONGEST || state_r == X_GUARD || state_r == X_SWEEP;
  assign scan_step  = scanning && i_peek_ready;
  assign o_peek_prn = scanning ? scan_r : cell_tag_r.prn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_take_r  <= '0;
      peek_fresh_r <= '0;
    end else begin
      scan_take_r  <= {scan_take_r[0], scan_step};
      peek_fresh_r <= {peek_fresh_r[0] && o_peek_prn == peek_prn_r, !scanning && i_peek_ready};
    end
  end

  always_ff @(posedge i_clk) begin
    scan_state_r <= '{state_r, scan_state_r[0]};
    scan_prn_r   <= '{scan_r, scan_prn_r[0]};
    peek_prn_r   <= o_peek_prn;
  end

  assign strongest_take = scan_take_r[1] && scan_state_r[1] == X_STRONGEST;
  assign guard_take = scan_take_r[1] && scan_state_r[1] == X_GUARD;
  assign sweep_take = scan_take_r[1] && scan_state_r[1] == X_SWEEP;
  assign guard_pending = guard_take || scan_take_r[0] && scan_state_r[0] == X_GUARD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= X_IDLE;
      scan_r  <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        X_IDLE: begin
          if (i_start) begin
            state_r <= X_STRONGEST;
            scan_r  <= '0;
          end
        end

        X_STRONGEST: begin
          if (scan_step) begin
            scan_r <= scan_r + PRN_W'(1);
            if (scan_last) begin
              state_r <= X_GUARD;
            end
          end
        end

        X_GUARD: begin
          if (scan_step) begin
            scan_r <= scan_r + PRN_W'(1);
            if (scan_last) begin
              state_r <= X_ISSUE;
            end
          end
        end

        X_ISSUE: begin
          if (i_abort || issue_done_r) begin
            state_r <= X_WAIT;
          end
        end

        // Wait until every replica cell is decided and the engines are empty
        X_WAIT: begin
          if (drain_count_r == 6'(DRAIN_CYCLES)) begin
            state_r <= i_abort ? X_DONE : X_SWEEP;
          end
        end

        X_SWEEP: begin
          if (scan_step) begin
            scan_r <= scan_r + PRN_W'(1);
            if (scan_last) begin
              state_r <= X_DONE;
            end
          end
        end

        // Let the last swept entries reach the table first
        X_DONE: begin
          if (scan_take_r == '0) begin
            o_done  <= 1'b1;
            state_r <= X_IDLE;
          end
        end

        default: state_r <= X_IDLE;
      endcase
    end
  end

  assign o_busy = state_r != X_IDLE;

  // Find the two strongest detected PRNs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == X_IDLE && i_start)) begin
      strong_valid_r <= '0;
    end else if (strongest_take && i_peek.detected) begin
      if (!strong_valid_r[0] || stronger(
              i_peek.peak,
              SCALE_W'(i_peek.exponent),
              strong_peak_r[0],
              SCALE_W'(strong_exponent_r[0])
          )) begin
        strong_valid_r <= {strong_valid_r[0], 1'b1};
      end else if (!strong_valid_r[1] || stronger(
              i_peek.peak,
              SCALE_W'(i_peek.exponent),
              strong_peak_r[1],
              SCALE_W'(strong_exponent_r[1])
          )) begin
        strong_valid_r[1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (strongest_take && i_peek.detected) begin
      if (!strong_valid_r[0] || stronger(
              i_peek.peak,
              SCALE_W'(i_peek.exponent),
              strong_peak_r[0],
              SCALE_W'(strong_exponent_r[0])
          )) begin
        strong_prn_r[1] <= strong_prn_r[0];
        strong_peak_r[1] <= strong_peak_r[0];
        strong_exponent_r[1] <= strong_exponent_r[0];
        strong_phase_r[1] <= strong_phase_r[0];
        strong_freq_r[1] <= strong_freq_r[0];
        strong_prn_r[0] <= scan_prn_r[1];
        strong_peak_r[0] <= i_peek.peak;
        strong_exponent_r[0] <= i_peek.exponent;
        strong_phase_r[0] <= i_peek.code_phase;
        strong_freq_r[0] <= i_peek.frequency;
      end else if (!strong_valid_r[1] || stronger(
              i_peek.peak,
              SCALE_W'(i_peek.exponent),
              strong_peak_r[1],
              SCALE_W'(strong_exponent_r[1])
          )) begin
        strong_prn_r[1] <= scan_prn_r[1];
        strong_peak_r[1] <= i_peek.peak;
        strong_exponent_r[1] <= i_peek.exponent;
        strong_phase_r[1] <= i_peek.code_phase;
        strong_freq_r[1] <= i_peek.frequency;
      end
    end
  end

  // Mark each detected PRN more than 2^G below a strong one
  always_ff @(posedge i_clk) begin
    if (state_r == X_IDLE && i_start) begin
      check_mask_r[0] <= '0;
      check_mask_r[1] <= '0;
    end else if (guard_take && i_peek.detected) begin
      for (int slot = 0; slot < 2; slot++) begin
        check_mask_r[slot][scan_prn_r[1]] <= strong_valid_r[slot] && strong_prn_r[slot] != scan_prn_r[1]
            && stronger(
            strong_peak_r[slot],
            SCALE_W'(strong_exponent_r[slot]),
            i_peek.peak,
            SCALE_W'(i_peek.exponent) + SCALE_W'(i_guard_steps)
        );
      end
    end
  end

  assign any_check = check_mask_r[0] | check_mask_r[1];

  // Lowest checked PRN after prn_r, or from PRN 1 at the start of the walk
  always_comb begin
    next_found = 1'b0;
    next_prn   = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (any_check[prn] && (PRN_W'(prn) > prn_r || scale_phase_r)) begin
        next_found = 1'b1;
        next_prn   = PRN_W'(prn);
      end
    end
  end

  // Jobs: step 0 is the code spectrum, steps 1 and 2 the replicas of slots 0 and 1
  assign o_issue_peek_prn = prn_r;
  assign o_job_valid = state_r == X_ISSUE && !guard_pending && !issue_done_r && !i_abort;
  assign job_fire = o_job_valid && i_job_ready;

  always_comb begin
    o_job = '0;
    o_job.first_block = 1'b1;
    o_job.last_block = 1'b1;
    o_job.last_cell = 1'b1;
    if (scale_phase_r) begin
      o_job.prn = strong_prn_r[slot_r];
      o_job.code = step_r == 2'd0;
      o_job.replica = step_r != 2'd0;
      o_job.scale = 1'b1;
      o_job.partner = strong_prn_r[slot_r];
      o_job.frequency = '0;
    end else begin
      o_job.prn = prn_r;
      o_job.code = step_r == 2'd0;
      o_job.replica = step_r != 2'd0;
      o_job.partner = strong_prn_r[step_r==2'd2];
      o_job.frequency = i_issue_frequency - strong_freq_r[step_r==2'd2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_done_r <= 1'b0;
      scale_phase_r <= 1'b1;
      slot_r <= 1'b0;
      step_r <= '0;
      prn_r <= '0;
    end else if (state_r == X_GUARD) begin
      issue_done_r <= 1'b0;
      scale_phase_r <= 1'b1;
      slot_r <= 1'b0;
      step_r <= '0;
      prn_r <= '0;
    end else if (state_r == X_ISSUE && !guard_pending && any_check == '0) begin
      issue_done_r <= 1'b1;
    end else if (job_fire && scale_phase_r) begin
      if (step_r == 2'd0) begin
        step_r <= 2'd1;
      end else if (!slot_r && strong_valid_r[1]) begin
        slot_r <= 1'b1;
        step_r <= 2'd0;
      end else begin
        scale_phase_r <= 1'b0;
        step_r <= 2'd0;
        prn_r <= next_prn;
      end
    end else if (job_fire) begin
      if (step_r == 2'd0 && check_mask_r[0][prn_r]) begin
        step_r <= 2'd1;
      end else if (step_r != 2'd2 && check_mask_r[1][prn_r]) begin
        step_r <= 2'd2;
      end else if (next_found) begin
        step_r <= 2'd0;
        prn_r  <= next_prn;
      end else begin
        issue_done_r <= 1'b1;
      end
    end
  end

  // Count replica cells from issue to decision
  assign cell_retired = (check_r == C_IDLE && cell_pending_r && cell_tag_r.scale) ||
      check_r == C_WRITE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 8'(job_fire && o_job.replica) - 8'(cell_retired);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != X_WAIT || !i_pipeline_idle || outstanding_r != '0 ||
        cell_pending_r || check_r != C_IDLE) begin
      drain_count_r <= '0;
    end else if (drain_count_r != 6'(DRAIN_CYCLES)) begin
      drain_count_r <= drain_count_r + 6'd1;
    end
  end

  // Take each replica cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_pending_r <= 1'b0;
    end else if (i_cell_valid) begin
      cell_pending_r <= 1'b1;
    end else if (check_r == C_IDLE) begin
      cell_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cell_valid) begin
      cell_tag_r <= i_cell_tag;
      cell_index_r <= i_peak_index;
      cell_peak_r <= i_peak;
      cell_exponent_r <= i_exponent;
    end
  end

  assign cell_slot = cell_tag_r.partner != strong_prn_r[0];

  always_ff @(posedge i_clk) begin
    if (check_r == C_IDLE && cell_pending_r && cell_tag_r.scale) begin
      scale_peak_r[cell_slot] <= cell_peak_r;
      scale_exponent_r[cell_slot] <= cell_exponent_r;
    end
  end

  // Predicted leak phase, the replica lag moved by the strong PRN's code phase
  assign predicted = cell_index_r + strong_phase_r[cell_slot];
  assign distance  = i_peek.code_phase - predicted;

  // Demote when 16 * weak * scale <= margin * strong * leak, each power taken to 16 bits
  mrl_acq_mul #(
      .A_W(MANTISSA_W + 1),
      .B_W(MANTISSA_W + 1)
  ) u_left (
      .i_clk    (i_clk),
      .i_a      (weak_mantissa_r),
      .i_b      (scale_mantissa_r),
      .o_product(left_product)
  );

  mrl_acq_mul #(
      .A_W(MANTISSA_W + 1),
      .B_W(MANTISSA_W + 1)
  ) u_right (
      .i_clk    (i_clk),
      .i_a      (strong_mantissa_r),
      .i_b      (leak_mantissa_r),
      .o_product(right_product)
  );

  mrl_acq_mul #(
      .A_W(2 * MANTISSA_W + 2),
      .B_W(MARGIN_W + 1)
  ) u_margin (
      .i_clk    (i_clk),
      .i_a      (right_product),
      .i_b      ({1'b0, i_margin}),
      .o_product(margin_product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= C_IDLE;
      o_write <= 1'b0;
    end else begin
      o_write <= sweep_take && i_refined[scan_prn_r[1]];
      case (check_r)
        C_IDLE: begin
          if (cell_pending_r && !cell_tag_r.scale) begin
            check_r <= C_NORMALIZE;
          end
        end

        C_NORMALIZE: begin
          if (peek_fresh_r[1]) begin
            check_r <= C_PRODUCT;
            wait_r  <= '0;
          end
        end

        C_PRODUCT, C_MARGIN: begin
          wait_r <= wait_r + 3'd1;
          if (wait_r == 3'd2) begin
            wait_r  <= '0;
            check_r <= check_r == C_PRODUCT ? C_MARGIN : C_COMPARE;
          end
        end

        C_COMPARE: begin
          check_r <= C_WRITE;
        end

        C_WRITE: begin
          if (peek_fresh_r[1]) begin
            o_write <= demote_r;
            check_r <= C_IDLE;
          end
        end

        default: check_r <= C_IDLE;
      endcase
    end
  end

  assign weak_norm   = normalize(i_peek.peak);
  assign scale_norm  = normalize(scale_peak_r[cell_slot]);
  assign strong_norm = normalize(strong_peak_r[cell_slot]);
  assign leak_norm   = normalize(cell_peak_r);

  always_ff @(posedge i_clk) begin
    if (check_r == C_NORMALIZE && peek_fresh_r[1]) begin
      weak_mantissa_r <= {1'b0, weak_norm[SCALE_W+:MANTISSA_W]};
      scale_mantissa_r <= {1'b0, scale_norm[SCALE_W+:MANTISSA_W]};
      strong_mantissa_r <= {1'b0, strong_norm[SCALE_W+:MANTISSA_W]};
      leak_mantissa_r <= {1'b0, leak_norm[SCALE_W+:MANTISSA_W]};
      left_exponent_r <= SCALE_W'(i_peek.exponent) + SCALE_W'(scale_exponent_r[cell_slot])
          + weak_norm[SCALE_W-1:0] + scale_norm[SCALE_W-1:0];
      right_exponent_r <= SCALE_W'(strong_exponent_r[cell_slot]) + SCALE_W'(cell_exponent_r)
          + strong_norm[SCALE_W-1:0] + leak_norm[SCALE_W-1:0];
      phase_match_r <= distance <= ACQ_INDEX_W'(2) || distance >= ACQ_INDEX_W'(ACQ_POINTS - 2);
    end
  end

  // Demote when the level is within the margin of the prediction
  always_ff @(posedge i_clk) begin
    if (check_r == C_COMPARE) begin
      demote_r <= phase_match_r && at_most(WIDE_W'(left_product) << 4, left_exponent_r,
                                           WIDE_W'(margin_product), right_exponent_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_write_prn   <= sweep_take ? scan_prn_r[1] : cell_tag_r.prn;
    o_write_entry <= i_peek;
    if (sweep_take) begin
      o_write_entry.refined <= 1'b1;
    end else begin
      o_write_entry.detected <= 1'b0;
      o_write_entry.xcorr <= 1'b1;
    end
  end

endmodule
