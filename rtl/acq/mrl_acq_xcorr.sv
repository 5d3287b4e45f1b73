// Cross-correlation check

module mrl_acq_xcorr
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  logic                               i_abort,
    input  logic        [         GUARD_W-1:0] i_guard_steps,
    input  logic        [        MARGIN_W-1:0] i_margin,
    input  logic        [          FREQ_W-1:0] i_uncertainty,
    input  logic        [       PRN_COUNT-1:0] i_refined,
    input  logic                               i_pipeline_idle,
    output logic                               o_done,
    output logic                               o_busy,
    // jobs
    output logic                               o_job_valid,
    output acq_tag_t                           o_job,
    input  logic                               i_job_ready,
    // replica cells
    input  logic                               i_cell_valid,
    input  acq_tag_t                           i_cell_tag,
    input  logic        [         POWER_W-1:0] i_peak,
    input  logic        [      EXPONENT_W-1:0] i_exponent,
    input  logic        [         POWER_W-1:0] i_probe,
    // candidates and entry floors
    output logic                               o_cand_read,
    output logic        [CANDIDATE_ADDR_W-1:0] o_cand_address,
    input  logic        [                63:0] i_cand_data,
    output logic        [           PRN_W-1:0] o_floor_prn,
    input  logic        [         POWER_W-1:0] i_entry_floor,
    // result table
    output logic        [           PRN_W-1:0] o_peek_prn,
    input  logic                               i_peek_fresh,
    input  acq_result_t                        i_peek,
    output logic                               o_write,
    output logic        [           PRN_W-1:0] o_write_prn,
    output acq_result_t                        o_write_entry
);

  localparam int SCALE_W = 7;
  localparam int DRAIN_CYCLES = 32;
  localparam int LINE_CYCLES = 7;
  localparam int WORD_W = 64;
  localparam int WORD_INDEX_W = $clog2(CANDIDATE_WORDS);

  typedef enum logic [4:0] {
    X_IDLE,
    X_STRONGEST,
    X_GUARD_ENTRY,
    X_GUARD_TEST,
    X_GUARD_READ,
    X_GUARD_WAIT,
    X_SCALE,
    X_NEXT,
    X_ENTRY,
    X_READ,
    X_FETCH,
    X_LOAD,
    X_CHECK,
    X_PLAN,
    X_LINE,
    X_ISSUE,
    X_WAIT,
    X_SWEEP,
    X_DONE
  } state_e;

  state_e                                state_r;
  logic           [           PRN_W-1:0] prn_r;
  logic           [     CANDIDATE_W-1:0] candidate_r;
  logic           [    WORD_INDEX_W-1:0] word_r;
  logic           [    WORD_INDEX_W-1:0] read_word_r;
  logic                                  slot_r;
  logic           [                 3:0] count_r;
  logic                                  peek_stable;
  logic           [           PRN_W-1:0] peek_named_r;
  logic                                  scan_take;
  logic                                  last_prn;

  // Strong PRNs and their scale cells
  logic           [                 1:0] strong_valid_r;
  logic           [           PRN_W-1:0] strong_prn_r     [        2];
  logic           [         POWER_W-1:0] strong_peak_r    [        2];
  logic           [      EXPONENT_W-1:0] strong_exponent_r[        2];
  logic           [     ACQ_INDEX_W-1:0] strong_phase_r   [        2];
  logic signed    [          FREQ_W-1:0] strong_freq_r    [        2];
  logic                                  stronger_0;
  logic                                  stronger_1;
  logic           [         POWER_W-1:0] compare_peak;
  logic           [         SCALE_W-1:0] compare_exponent;
  logic           [                 1:0] strong_order     [        2];
  logic           [                 1:0] checks;
  logic                                  scale_code_r;

  // Examined candidates per PRN, from the guard scan
  logic           [       PRN_COUNT-1:0] examined_r;
  logic           [     CANDIDATE_W-1:0] last_r           [PRN_COUNT];
  logic                                  any_checked_r;
  logic           [      CANDIDATES-1:0] guard_hits_r;
  logic           [      CANDIDATES-1:0] guard_hits;
  logic                                  guard_checked;
  logic                                  guard_passed_r;

  // Walk over the examined candidates of one PRN, with words 0 and 1 of a candidate laid over
  // its fields, because the walk and the guard scan read only some of them
  /* verilator lint_off UNUSEDSIGNAL */
  acq_candidate_t                        word_0_cand;
  acq_candidate_t                        word_1_cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  walk_read;
  logic                                  guard_read;
  logic                                  read_pipe_r;
  logic           [                 1:0] checked_r;
  logic                                  code_issued_r;
  logic                                  prn_issued_r;
  logic           [         POWER_W-1:0] cand_peak_r;
  logic           [      EXPONENT_W-1:0] cand_exponent_r;
  logic           [         POWER_W-1:0] cand_floor_r;
  logic           [     ACQ_INDEX_W-1:0] cand_index_r;
  logic signed    [          FREQ_W-1:0] cand_freq_r;
  logic                                  next_found;
  logic           [           PRN_W-1:0] next_prn;
  logic                                  job_fire;
  logic                                  leak_fire;

  // Replica frequency toward the nearest line
  logic signed    [          FREQ_W-1:0] difference_r;
  logic signed    [          FREQ_W-1:0] line_replica;

  // Leak decisions
  logic                                  q2_pending;
  logic                                  queue_full;
  logic                                  settled;
  logic           [           PRN_W-1:0] head_prn;
  logic                                  decide_slot;
  logic                                  move_write;
  logic                                  decide_peek;
  logic                                  decide_read;
  logic           [CANDIDATE_ADDR_W-1:0] decide_address;
  logic                                  drained;
  logic           [                 5:0] drain_count_r;

  // Order two powers a 2^ae and b 2^be exactly, as {greater, less}
  function automatic logic [1:0] order(logic [POWER_W-1:0] a, logic [SCALE_W-1:0] a_exponent,
                                       logic [POWER_W-1:0] b, logic [SCALE_W-1:0] b_exponent);
    logic                 swap;
    logic [  SCALE_W-1:0] distance;
    logic [  POWER_W-1:0] high;
    logic [  POWER_W-1:0] low;
    logic [2*POWER_W-1:0] shifted;
    logic                 high_greater;
    logic                 high_less;
    swap = b_exponent > a_exponent;
    distance = swap ? b_exponent - a_exponent : a_exponent - b_exponent;
    high = swap ? b : a;
    low = swap ? a : b;
    shifted = (2 * POWER_W)'(high) << distance[$clog2(POWER_W)-1:0];
    if (distance >= SCALE_W'(POWER_W)) begin
      high_greater = high != '0;
      high_less = high == '0 && low != '0;
    end else begin
      high_greater = shifted > (2 * POWER_W)'(low);
      high_less = shifted < (2 * POWER_W)'(low);
    end
    return swap ? {high_less, high_greater} : {high_greater, high_less};
  endfunction

  // Name one PRN at a time and take the entry once it is shown for that PRN
  assign o_peek_prn = decide_peek ? head_prn : prn_r;
  assign peek_stable = i_peek_fresh && o_peek_prn == peek_named_r;
  assign scan_take = peek_stable && !decide_peek && state_r inside {X_STRONGEST, X_GUARD_ENTRY,
      X_ENTRY, X_SWEEP};
  assign last_prn = prn_r == PRN_W'(PRN_COUNT - 1);

  always_ff @(posedge i_clk) begin
    peek_named_r <= o_peek_prn;
  end

  // Two shared compares against the strong PRNs, with the peeked entry while the strongest are
  // found and with the candidate raised by the guard afterwards
  assign compare_peak = state_r == X_STRONGEST ? i_peek.peak : cand_peak_r;
  assign compare_exponent = state_r == X_STRONGEST ? SCALE_W'(i_peek.exponent)
      : SCALE_W'(cand_exponent_r) + SCALE_W'(i_guard_steps);
  assign strong_order[0] = order(
      strong_peak_r[0], SCALE_W'(strong_exponent_r[0]), compare_peak, compare_exponent
  );
  assign strong_order[1] = order(
      strong_peak_r[1], SCALE_W'(strong_exponent_r[1]), compare_peak, compare_exponent
  );
  assign stronger_0 = strong_order[0][0];
  assign stronger_1 = strong_order[1][0];
  assign checks[0] = strong_valid_r[0] && strong_prn_r[0] != prn_r && strong_order[0][1];
  assign checks[1] = strong_valid_r[1] && strong_prn_r[1] != prn_r && strong_order[1][1];

  // Candidate RAM reads, a decision first and the walk when the decision does not read
  assign walk_read = state_r == X_READ && !decide_read;
  assign guard_read = state_r == X_GUARD_READ;
  assign o_cand_read = decide_read || walk_read || guard_read;
  assign o_cand_address = decide_read ? decide_address : {prn_r, candidate_r, word_r};
  assign word_0_cand = acq_candidate_t'((CANDIDATE_WORDS * WORD_W)'(i_cand_data));
  assign word_1_cand = acq_candidate_t'((CANDIDATE_WORDS * WORD_W)'(i_cand_data) << WORD_W);
  assign o_floor_prn = prn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pipe_r <= 1'b0;
    end else begin
      read_pipe_r <= walk_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      read_word_r <= word_r;
    end
  end

  // Lowest examined PRN after the one walked last
  always_comb begin
    next_found = 1'b0;
    next_prn   = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (examined_r[prn] && (PRN_W'(prn) > prn_r || !prn_issued_r)) begin
        next_found = 1'b1;
        next_prn   = PRN_W'(prn);
      end
    end
  end

  // Jobs
  assign o_job_valid = !i_abort && (state_r == X_SCALE && any_checked_r
      || state_r == X_ISSUE && (!code_issued_r || !queue_full));
  assign job_fire = o_job_valid && i_job_ready;
  assign leak_fire = job_fire && state_r == X_ISSUE && code_issued_r;

  always_comb begin
    o_job = '0;
    o_job.first_block = 1'b1;
    o_job.last_block = 1'b1;
    o_job.first_cell = 1'b1;
    o_job.last_cell = 1'b1;
    if (state_r == X_SCALE) begin
      o_job.prn = strong_prn_r[slot_r];
      o_job.code = scale_code_r;
      o_job.replica = !scale_code_r;
      o_job.scale = 1'b1;
      o_job.partner = strong_prn_r[slot_r];
    end else begin
      o_job.prn = prn_r;
      o_job.code = !code_issued_r;
      o_job.replica = code_issued_r;
      o_job.partner = strong_prn_r[slot_r];
      o_job.frequency = difference_r;
      o_job.seek = strong_phase_r[slot_r];
      o_job.probe = cand_index_r;
    end
  end

  // Replica frequency, the difference moved toward the nearest line by the uncertainty
  mrl_acq_xcorr_line u_line (
      .i_clk        (i_clk),
      .i_difference (difference_r),
      .i_uncertainty(i_uncertainty),
      .o_replica    (line_replica)
  );

  // Take the difference, then replace it by the replica frequency that the leak cell carries
  always_ff @(posedge i_clk) begin
    if (state_r == X_PLAN) begin
      difference_r <= cand_freq_r - strong_freq_r[slot_r];
    end
    if (state_r == X_LINE && count_r == 4'(LINE_CYCLES)) begin
      difference_r <= line_replica;
    end
  end

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= X_IDLE;
      prn_r <= '0;
      candidate_r <= '0;
      word_r <= '0;
      slot_r <= 1'b0;
      count_r <= '0;
      prn_issued_r <= 1'b0;
      code_issued_r <= 1'b0;
      scale_code_r <= 1'b1;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        X_IDLE: begin
          if (i_start) begin
            state_r <= X_STRONGEST;
            prn_r   <= '0;
          end
        end

        X_STRONGEST: begin
          if (scan_take) begin
            prn_r <= prn_r + PRN_W'(1);
            if (last_prn) begin
              state_r <= X_GUARD_ENTRY;
            end
          end
        end

        // Candidate 0 is the entry, the others are read from word 0 of their RAM lines
        X_GUARD_ENTRY: begin
          if (scan_take) begin
            candidate_r <= '0;
            word_r <= '0;
            if (i_peek.valid) begin
              state_r <= X_GUARD_TEST;
            end else begin
              prn_r <= prn_r + PRN_W'(1);
              if (last_prn) begin
                state_r <= X_SCALE;
                slot_r <= 1'b0;
                scale_code_r <= 1'b1;
              end
            end
          end
        end

        X_GUARD_TEST: begin
          if (candidate_r == CANDIDATE_W'(CANDIDATES - 1)) begin
            prn_r <= prn_r + PRN_W'(1);
            state_r <= last_prn ? X_SCALE : X_GUARD_ENTRY;
            slot_r <= 1'b0;
            scale_code_r <= 1'b1;
          end else begin
            candidate_r <= candidate_r + CANDIDATE_W'(1);
            state_r <= X_GUARD_READ;
          end
        end

        X_GUARD_READ: state_r <= X_GUARD_WAIT;

        X_GUARD_WAIT: state_r <= X_GUARD_TEST;

        // Code spectrum and scale cell of q1, then of q2
        X_SCALE: begin
          if (i_abort || !strong_valid_r[0] || !any_checked_r) begin
            state_r <= X_WAIT;
          end else if (job_fire) begin
            scale_code_r <= !scale_code_r;
            if (!scale_code_r && !slot_r && strong_valid_r[1]) begin
              slot_r <= 1'b1;
            end else if (!scale_code_r) begin
              state_r <= X_NEXT;
              prn_issued_r <= 1'b0;
            end
          end
        end

        // Hold PRNs after q2 until q2 is decided, because a move changes its entry
        X_NEXT: begin
          if (i_abort || !next_found) begin
            state_r <= X_WAIT;
          end else if (!(q2_pending && next_prn > strong_prn_r[1]) && !queue_full) begin
            prn_r <= next_prn;
            prn_issued_r <= 1'b1;
            code_issued_r <= 1'b0;
            candidate_r <= '0;
            state_r <= X_ENTRY;
          end
        end

        X_ENTRY: begin
          if (scan_take) begin
            state_r <= X_CHECK;
          end
        end

        // Words 0 and 1 hold the peak, exponent, phase, floor and frequency
        X_READ: begin
          if (walk_read) begin
            word_r <= word_r + WORD_INDEX_W'(1);
            if (word_r == WORD_INDEX_W'(1)) begin
              state_r <= X_FETCH;
            end
          end
        end

        X_FETCH: state_r <= X_LOAD;

        X_LOAD: state_r <= X_CHECK;

        X_CHECK: begin
          slot_r  <= 1'b0;
          state_r <= X_PLAN;
        end

        // Leak cell against each strong PRN that checks the candidate
        X_PLAN: begin
          count_r <= '0;
          if (checked_r[slot_r]) begin
            state_r <= X_LINE;
          end else if (!slot_r) begin
            slot_r <= 1'b1;
          end else if (candidate_r != last_r[prn_r]) begin
            candidate_r <= candidate_r + CANDIDATE_W'(1);
            word_r <= '0;
            state_r <= X_READ;
          end else begin
            state_r <= X_NEXT;
          end
        end

        X_LINE: begin
          count_r <= count_r + 4'd1;
          if (count_r == 4'(LINE_CYCLES)) begin
            state_r <= X_ISSUE;
          end
        end

        // The code job of the PRN goes ahead of its first leak cell
        X_ISSUE: begin
          if (i_abort) begin
            state_r <= X_WAIT;
          end else if (job_fire && !code_issued_r) begin
            code_issued_r <= 1'b1;
          end else if (leak_fire) begin
            if (!slot_r) begin
              slot_r  <= 1'b1;
              state_r <= X_PLAN;
            end else if (candidate_r != last_r[prn_r]) begin
              candidate_r <= candidate_r + CANDIDATE_W'(1);
              word_r <= '0;
              state_r <= X_READ;
            end else begin
              state_r <= X_NEXT;
            end
          end
        end

        // Wait until every replica cell is decided and the engines are empty
        X_WAIT: begin
          if (drained) begin
            state_r <= i_abort ? X_DONE : X_SWEEP;
            prn_r   <= '0;
          end
        end

        X_SWEEP: begin
          if (scan_take) begin
            prn_r <= prn_r + PRN_W'(1);
            if (last_prn) begin
              state_r <= X_DONE;
            end
          end
        end

        X_DONE: begin
          o_done  <= 1'b1;
          state_r <= X_IDLE;
        end

        default: state_r <= X_IDLE;
      endcase
    end
  end

  assign o_busy = state_r != X_IDLE;

  // Find the two strongest detected PRNs, the lowest PRN on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == X_IDLE && i_start)) begin
      strong_valid_r <= '0;
    end else if (state_r == X_STRONGEST && scan_take && i_peek.detected) begin
      if (!strong_valid_r[0] || stronger_0) begin
        strong_valid_r <= {strong_valid_r[0], 1'b1};
      end else if (!strong_valid_r[1] || stronger_1) begin
        strong_valid_r[1] <= 1'b1;
      end
    end
  end

  // A move of q2 changes its entry for the PRNs after it
  always_ff @(posedge i_clk) begin
    if (state_r == X_STRONGEST && scan_take && i_peek.detected) begin
      if (!strong_valid_r[0] || stronger_0) begin
        strong_prn_r[1] <= strong_prn_r[0];
        strong_peak_r[1] <= strong_peak_r[0];
        strong_exponent_r[1] <= strong_exponent_r[0];
        strong_phase_r[1] <= strong_phase_r[0];
        strong_freq_r[1] <= strong_freq_r[0];
        strong_prn_r[0] <= prn_r;
        strong_peak_r[0] <= i_peek.peak;
        strong_exponent_r[0] <= i_peek.exponent;
        strong_phase_r[0] <= i_peek.code_phase;
        strong_freq_r[0] <= i_peek.frequency;
      end else if (!strong_valid_r[1] || stronger_1) begin
        strong_prn_r[1] <= prn_r;
        strong_peak_r[1] <= i_peek.peak;
        strong_exponent_r[1] <= i_peek.exponent;
        strong_phase_r[1] <= i_peek.code_phase;
        strong_freq_r[1] <= i_peek.frequency;
      end
    end else if (move_write && strong_valid_r[1] && head_prn == strong_prn_r[1]) begin
      strong_peak_r[1] <= o_write_entry.peak;
      strong_exponent_r[1] <= o_write_entry.exponent;
      strong_phase_r[1] <= o_write_entry.code_phase;
      strong_freq_r[1] <= o_write_entry.frequency;
    end
  end

  // Guard scan: the last candidate that passes the ratio test, and whether one up to it is checked
  always_ff @(posedge i_clk) begin
    if (state_r == X_GUARD_ENTRY && scan_take) begin
      cand_peak_r <= i_peek.peak;
      cand_exponent_r <= i_peek.exponent;
      guard_passed_r <= i_peek.detected;
    end else if (state_r == X_GUARD_WAIT) begin
      cand_peak_r <= word_0_cand.peak;
      cand_exponent_r <= word_0_cand.exponent;
      guard_passed_r <= word_0_cand.passed;
    end else if (state_r == X_ENTRY && scan_take) begin
      cand_peak_r <= i_peek.peak;
      cand_exponent_r <= i_peek.exponent;
      cand_floor_r <= i_entry_floor;
      cand_index_r <= i_peek.code_phase;
      cand_freq_r <= i_peek.frequency;
    end else if (read_pipe_r && read_word_r == '0) begin
      // The floor straddles words 0 and 1, and each overlay holds zeros outside its word
      cand_peak_r <= word_0_cand.peak;
      cand_exponent_r <= word_0_cand.exponent;
      cand_floor_r <= word_0_cand.floor_level;
      cand_index_r <= word_0_cand.index;
    end else if (read_pipe_r) begin
      cand_floor_r <= cand_floor_r | word_1_cand.floor_level;
      cand_freq_r  <= word_1_cand.frequency;
    end else if (state_r == X_CHECK) begin
      checked_r <= checks;
    end
  end

  assign guard_checked = checks != '0;

  always_comb begin
    guard_hits = guard_hits_r;
    guard_hits[candidate_r] = guard_checked;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == X_IDLE && i_start) begin
      examined_r <= '0;
      any_checked_r <= 1'b0;
    end else if (state_r == X_GUARD_TEST && guard_passed_r) begin
      examined_r[prn_r] <= 1'b1;
      last_r[prn_r] <= candidate_r;
      if (guard_hits != '0) begin
        any_checked_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == X_GUARD_ENTRY) begin
      guard_hits_r <= '0;
    end else if (state_r == X_GUARD_TEST) begin
      guard_hits_r <= guard_hits;
    end
  end

  // Leak decisions, moves and table writes
  mrl_acq_xcorr_decide u_decide (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (state_r == X_IDLE && i_start),
      .i_idle           (state_r == X_IDLE),
      .i_next           (state_r == X_NEXT),
      .i_margin         (i_margin),
      .i_refined        (i_refined),
      .i_leak_fire      (leak_fire),
      .i_prn            (prn_r),
      .i_candidate      (candidate_r),
      .i_slot           (slot_r),
      .i_peak           (cand_peak_r),
      .i_exponent       (cand_exponent_r),
      .i_floor          (cand_floor_r),
      .o_queue_full     (queue_full),
      .o_settled        (settled),
      .i_first_prn      (strong_prn_r[0]),
      .i_second_valid   (strong_valid_r[1]),
      .i_second_prn     (strong_prn_r[1]),
      .o_q2_pending     (q2_pending),
      .o_head_prn       (head_prn),
      .o_slot           (decide_slot),
      .i_strong_peak    (strong_peak_r[decide_slot]),
      .i_strong_exponent(strong_exponent_r[decide_slot]),
      .i_last           (last_r[head_prn]),
      .o_move_write     (move_write),
      .i_cell_valid     (i_cell_valid),
      .i_cell_tag       (i_cell_tag),
      .i_cell_peak      (i_peak),
      .i_cell_exponent  (i_exponent),
      .i_probe          (i_probe),
      .o_cand_read      (decide_read),
      .o_cand_address   (decide_address),
      .i_cand_data      (i_cand_data),
      .o_peek           (decide_peek),
      .i_peek_stable    (peek_stable),
      .i_peek           (i_peek),
      .i_sweep_take     (state_r == X_SWEEP && scan_take),
      .o_write          (o_write),
      .o_write_prn      (o_write_prn),
      .o_write_entry    (o_write_entry)
  );

  // Count the drain before the sweep
  assign drained = drain_count_r == 6'(DRAIN_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != X_WAIT || !i_pipeline_idle || !settled) begin
      drain_count_r <= '0;
    end else if (!drained) begin
      drain_count_r <= drain_count_r + 6'd1;
    end
  end

`ifdef FORMAL
  // Code job that the pending cell jobs rely on, for the job order proof
  logic             holds_code;
  logic [PRN_W-1:0] held_code_prn;

  assign holds_code = state_r == X_SCALE && !scale_code_r || code_issued_r && state_r inside {
      X_ENTRY, X_READ, X_FETCH, X_LOAD, X_CHECK, X_PLAN, X_LINE, X_ISSUE};
  assign held_code_prn = state_r == X_SCALE ? strong_prn_r[slot_r] : prn_r;
`endif

`ifndef SYNTHESIS
  a_decision_reads_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_read |-> !guard_read);
`endif

endmodule
