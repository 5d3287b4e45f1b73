// Leak decisions of the cross-correlation check

module mrl_acq_xcorr_decide
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  logic                               i_idle,
    input  logic                               i_next,
    input  logic        [        MARGIN_W-1:0] i_margin,
    input  logic        [       PRN_COUNT-1:0] i_refined,
    // leak cells as the walk issues them
    input  logic                               i_leak_fire,
    input  logic        [           PRN_W-1:0] i_prn,
    input  logic        [     CANDIDATE_W-1:0] i_candidate,
    input  logic                               i_slot,
    input  logic        [         POWER_W-1:0] i_peak,
    input  logic        [      EXPONENT_W-1:0] i_exponent,
    input  logic        [         POWER_W-1:0] i_floor,
    output logic                               o_queue_full,
    output logic                               o_settled,
    // strong PRNs, the one named by o_slot on i_strong_peak and i_strong_exponent
    input  logic        [           PRN_W-1:0] i_first_prn,
    input  logic                               i_second_valid,
    input  logic        [           PRN_W-1:0] i_second_prn,
    output logic                               o_q2_pending,
    output logic        [           PRN_W-1:0] o_head_prn,
    output logic                               o_slot,
    input  logic        [         POWER_W-1:0] i_strong_peak,
    input  logic        [      EXPONENT_W-1:0] i_strong_exponent,
    input  logic        [     CANDIDATE_W-1:0] i_last,
    output logic                               o_move_write,
    // replica cells
    input  logic                               i_cell_valid,
    // Only the scale flag and the partner are read from the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_tag_t                           i_cell_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [         POWER_W-1:0] i_cell_peak,
    input  logic        [      EXPONENT_W-1:0] i_cell_exponent,
    input  logic        [         POWER_W-1:0] i_probe,
    // candidate reads
    output logic                               o_cand_read,
    output logic        [CANDIDATE_ADDR_W-1:0] o_cand_address,
    input  logic        [                63:0] i_cand_data,
    // result table
    output logic                               o_peek,
    input  logic                               i_peek_stable,
    input  acq_result_t                        i_peek,
    input  logic                               i_sweep_take,
    output logic                               o_write,
    output logic        [           PRN_W-1:0] o_write_prn,
    output acq_result_t                        o_write_entry
);

  localparam int QUEUE_DEPTH = 6;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int WORD_W = 64;
  localparam int WORD_INDEX_W = $clog2(CANDIDATE_WORDS);

  typedef enum logic [3:0] {
    D_IDLE,
    D_START,
    D_COMPARE,
    D_ENTRY,
    D_READ,
    D_FETCH,
    D_WRITE
  } decide_e;

  // One queue entry per leak cell in flight, and one marker after the last cell of a PRN
  typedef struct packed {
    logic                   marker;
    logic [PRN_W-1:0]       prn;
    logic [CANDIDATE_W-1:0] candidate;
    logic                   slot;
    logic [POWER_W-1:0]     peak;
    logic [EXPONENT_W-1:0]  exponent;
    logic [POWER_W-1:0]     floor_level;
  } pending_t;

  decide_e                           decide_r;
  logic                              marker_due_r;
  logic                              q2_pending_r;

  // Word 0 of a candidate read, laid over its fields for the ratio flag
  /* verilator lint_off UNUSEDSIGNAL */
  acq_candidate_t                    word_0_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scale cells of the strong PRNs
  logic           [     POWER_W-1:0] scale_peak_r       [          2];
  logic           [  EXPONENT_W-1:0] scale_exponent_r   [          2];

  // Pending leak cells
  pending_t                          queue_r            [QUEUE_DEPTH];
  logic           [     QUEUE_W-1:0] queue_write_r;
  logic           [     QUEUE_W-1:0] queue_read_r;
  logic           [       QUEUE_W:0] queue_count_r;
  logic                              queue_push;
  logic                              queue_pop;
  logic                              marker_push;
  pending_t                          queue_in;
  pending_t                          head;
  logic                              queue_full;

  // Leak decision
  logic                              cell_pending_r;
  logic           [     POWER_W-1:0] level_r;
  logic           [  EXPONENT_W-1:0] leak_exponent_r;
  logic           [  CANDIDATES-1:0] leak_r;
  logic           [   PRN_COUNT-1:0] moved_r;
  logic                              leak_done;
  logic                              leak_found;
  logic                              decide_slot;
  logic           [             2:0] chosen;
  logic                              moved;
  logic                              decide_peek;
  logic                              decide_read;
  logic                              decide_take;
  logic           [WORD_INDEX_W-1:0] decide_word_r;
  logic           [WORD_INDEX_W-1:0] decide_read_word_r;
  logic                              decide_pipe_r;
  logic                              moved_passed_r;

  // Overlay one candidate word on the fields of an entry
  function automatic acq_result_t take_word(acq_result_t entry, logic [WORD_W-1:0] data, int word);
    // A move keeps the entry's own floor and takes the ratio flag elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    acq_candidate_t piece;
    acq_candidate_t mask;
    /* verilator lint_on UNUSEDSIGNAL */
    piece = acq_candidate_t'((CANDIDATE_WORDS * WORD_W)'(data) << (word * WORD_W));
    mask = acq_candidate_t'((CANDIDATE_WORDS * WORD_W)'({WORD_W{1'b1}}) << (word * WORD_W));
    entry.code_phase = entry.code_phase & ~mask.index | piece.index;
    entry.frequency = entry.frequency & ~mask.frequency | piece.frequency;
    entry.bin = entry.bin & ~mask.bin | piece.bin;
    entry.peak = entry.peak & ~mask.peak | piece.peak;
    entry.second_peak = entry.second_peak & ~mask.second | piece.second;
    entry.peak_before = entry.peak_before & ~mask.peak_before | piece.peak_before;
    entry.peak_after = entry.peak_after & ~mask.peak_after | piece.peak_after;
    entry.exponent = entry.exponent & ~mask.exponent | piece.exponent;
    return entry;
  endfunction

  // Name the PRN at the head while its entry is taken, and read its candidate words
  assign decide_peek = decide_r == D_ENTRY;
  assign decide_take = i_peek_stable && decide_peek;
  assign decide_read = decide_r == D_READ;
  assign word_0_cand = acq_candidate_t'((CANDIDATE_WORDS * WORD_W)'(i_cand_data));
  assign o_peek = decide_peek;
  assign o_cand_read = decide_read;
  assign o_cand_address = {head.prn, chosen[CANDIDATE_W-1:0], decide_word_r};

  // Queue a leak cell as it issues, and a marker once the PRN has issued its last
  assign queue_full = queue_count_r >= (QUEUE_W + 1)'(QUEUE_DEPTH - 1);
  assign marker_push = i_next && marker_due_r;
  assign queue_push = i_leak_fire || marker_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_idle) begin
      marker_due_r <= 1'b0;
    end else if (i_leak_fire) begin
      marker_due_r <= 1'b1;
    end else if (marker_push) begin
      marker_due_r <= 1'b0;
    end
  end

  always_comb begin
    queue_in = '0;
    queue_in.marker = marker_push;
    queue_in.prn = i_prn;
    queue_in.candidate = i_candidate;
    queue_in.slot = i_slot;
    queue_in.peak = i_peak;
    queue_in.exponent = i_exponent;
    queue_in.floor_level = i_floor;
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_write_r] <= queue_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_write_r <= '0;
      queue_read_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_write_r <= queue_write_r == QUEUE_W'(QUEUE_DEPTH - 1) ? '0
            : queue_write_r + QUEUE_W'(1);
      end
      if (queue_pop) begin
        queue_read_r <= queue_read_r == QUEUE_W'(QUEUE_DEPTH - 1) ? '0 : queue_read_r + QUEUE_W'(1);
      end
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  assign head = queue_r[queue_read_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_idle) begin
      q2_pending_r <= 1'b0;
    end else if (marker_push && i_second_valid && i_prn == i_second_prn) begin
      q2_pending_r <= 1'b1;
    end else if (queue_pop && head.marker && head.prn == i_second_prn) begin
      q2_pending_r <= 1'b0;
    end
  end

  // Take each replica cell, a scale cell at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_pending_r <= 1'b0;
    end else if (i_cell_valid && !i_cell_tag.scale) begin
      cell_pending_r <= 1'b1;
    end else if (decide_r == D_START) begin
      cell_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cell_valid && !i_cell_tag.scale) begin
      level_r <= i_probe;
      leak_exponent_r <= i_cell_exponent;
    end
    if (i_cell_valid && i_cell_tag.scale) begin
      scale_peak_r[i_cell_tag.partner!=i_first_prn] <= i_cell_peak;
      scale_exponent_r[i_cell_tag.partner!=i_first_prn] <= i_cell_exponent;
    end
  end

  // Leak when 16 P_c S_q <= M (P_q L + S_q floor), computed exactly
  assign decide_slot = head.slot;

  mrl_acq_leak u_leak (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (decide_r == D_START),
      .i_margin         (i_margin),
      .i_weak           (head.peak),
      .i_weak_exponent  (head.exponent),
      .i_floor          (head.floor_level),
      .i_strong         (i_strong_peak),
      .i_strong_exponent(i_strong_exponent),
      .i_scale          (scale_peak_r[decide_slot]),
      .i_scale_exponent (scale_exponent_r[decide_slot]),
      .i_level          (level_r),
      .i_level_exponent (leak_exponent_r),
      .o_done           (leak_done),
      .o_leak           (leak_found)
  );

  // First examined candidate that is not a leak, 4 when every one is
  always_comb begin
    chosen = 3'd4;
    for (int k = CANDIDATES - 1; k >= 0; k--) begin
      if (CANDIDATE_W'(k) <= i_last && !leak_r[k]) begin
        chosen = 3'(k);
      end
    end
  end

  assign moved = chosen != 3'd4 && moved_passed_r;
  assign queue_pop = decide_r == D_COMPARE && leak_done || decide_r == D_WRITE
      || decide_r == D_IDLE && queue_count_r != '0 && head.marker && chosen == 3'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= D_IDLE;
      decide_word_r <= '0;
      decide_pipe_r <= 1'b0;
      leak_r <= '0;
    end else begin
      decide_pipe_r <= decide_read;
      case (decide_r)
        D_IDLE: begin
          if (queue_count_r != '0 && head.marker) begin
            if (chosen == 3'd0) begin
              leak_r <= '0;
            end else begin
              decide_r <= D_ENTRY;
            end
          end else if (queue_count_r != '0 && cell_pending_r) begin
            decide_r <= D_START;
          end
        end

        D_START: decide_r <= D_COMPARE;

        D_COMPARE: begin
          if (leak_done) begin
            decide_r <= D_IDLE;
            if (leak_found) begin
              leak_r[head.candidate] <= 1'b1;
            end
          end
        end

        // Move to a weaker candidate or clear the detection
        D_ENTRY: begin
          if (decide_take) begin
            decide_word_r <= '0;
            decide_r <= chosen == 3'd4 ? D_WRITE : D_READ;
          end
        end

        D_READ: begin
          decide_word_r <= decide_word_r + WORD_INDEX_W'(1);
          if (decide_word_r == WORD_INDEX_W'(CANDIDATE_WORDS - 1)) begin
            decide_r <= D_FETCH;
          end
        end

        D_FETCH: decide_r <= D_WRITE;

        D_WRITE: begin
          decide_r <= D_IDLE;
          leak_r   <= '0;
        end

        default: decide_r <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    decide_read_word_r <= decide_word_r;
    if (decide_pipe_r && decide_read_word_r == '0) begin
      moved_passed_r <= word_0_cand.passed;
    end
  end

  // Record a move
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      moved_r <= '0;
    end else if (decide_r == D_WRITE && moved) begin
      moved_r[head.prn] <= 1'b1;
    end
  end

  assign o_queue_full = queue_full;
  assign o_settled = queue_count_r == '0 && !cell_pending_r && decide_r == D_IDLE;
  assign o_q2_pending = q2_pending_r;
  assign o_head_prn = head.prn;
  assign o_slot = decide_slot;
  assign o_move_write = decide_r == D_WRITE && moved;

  // Table writes: the decision of a PRN, then refined in the sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write <= 1'b0;
    end else begin
      o_write <= i_sweep_take && i_refined[i_prn] && !moved_r[i_prn] || decide_r == D_WRITE;
    end
  end

  // Words of a moved candidate go straight into the entry, and only when the candidate passed
  always_ff @(posedge i_clk) begin
    if (decide_take) begin
      o_write_entry <= i_peek;
    end else if (decide_pipe_r && (decide_read_word_r == '0 ? word_0_cand.passed : moved_passed_r))
        begin
      for (int word = 0; word < CANDIDATE_WORDS; word++) begin
        if (decide_read_word_r == WORD_INDEX_W'(word)) begin
          o_write_entry <= take_word(o_write_entry, i_cand_data, word);
        end
      end
    end else if (i_sweep_take) begin
      o_write_prn <= i_prn;
      o_write_entry <= i_peek;
      o_write_entry.refined <= 1'b1;
    end else if (decide_r == D_WRITE) begin
      o_write_prn <= head.prn;
      o_write_entry.xcorr <= 1'b1;
      o_write_entry.detected <= moved;
    end
  end

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  a_cell_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_pending_r && decide_r == D_IDLE |-> queue_count_r != '0 && !head.marker);

  a_level_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell_valid && !i_cell_tag.scale |-> !(decide_r inside {D_START, D_COMPARE}));
`endif

endmodule
