// Acquisition sequencer and decisions

module mrl_acq_ctrl
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  acq_cfg_t                        i_cfg,
    input  logic                            i_start,
    input  logic                            i_abort,
    output logic                            o_busy,
    output logic                            o_done,
    output acq_status_t                     o_status,
    input  logic                            i_bb_valid,
    input  sample_index_t                   i_bb_index,
    // snapshot handshake
    output logic                            o_snap_capture,
    output sample_index_t                   o_snap_start_index,
    output logic          [            3:0] o_snap_ms,
    output logic                            o_snap_cancel,
    input  logic                            i_snap_refused,
    input  logic                            i_snap_busy,
    input  logic                            i_snap_done,
    output logic                            o_snap_read_lock,
    input  logic                            i_snap_read_granted,
    // jobs to the feeder
    output coherent_e                       o_coherent,
    output logic                            o_job_valid,
    output acq_tag_t                        o_job,
    input  logic                            i_job_ready,
    input  logic                            i_pipeline_idle,
    // finished cells
    input  logic                            i_cell_valid,
    input  acq_tag_t                        i_cell_tag,
    input  logic          [ACQ_INDEX_W-1:0] i_peak_index,
    input  logic          [    POWER_W-1:0] i_peak,
    input  logic          [    POWER_W-1:0] i_second,
    input  logic          [    POWER_W-1:0] i_before,
    input  logic          [    POWER_W-1:0] i_after,
    input  logic          [ EXPONENT_W-1:0] i_exponent,
    input  logic          [    POWER_W-1:0] i_floor,
    input  logic          [    POWER_W-1:0] i_probe,
    input  logic                            i_saturated,
    // result table
    output logic                            o_clear,
    output logic                            o_write,
    output logic          [      PRN_W-1:0] o_write_prn,
    output acq_result_t                     o_write_entry,
    output logic          [      PRN_W-1:0] o_issue_peek_prn,
    input  logic signed   [     FREQ_W-1:0] i_issue_frequency,
    input  logic                            i_issue_ready,
    output logic          [      PRN_W-1:0] o_decide_peek_prn,
    // The check waits for a fresh entry instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            i_peek_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_peek_fresh,
    // Only the fields of the kept result are read from the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_result_t                     i_decide_peek
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int REFINE_CELLS = 4;

  typedef enum logic [4:0] {
    S_IDLE,
    S_SETUP,
    S_CAPTURE,
    S_CAPTURE_WAIT,
    S_LOCK,
    S_SEARCH,
    S_SEARCH_DRAIN,
    S_REFINE,
    S_REFINE_DRAIN,
    S_XCORR,
    S_REMEASURE,
    S_REMEASURE_DRAIN,
    S_LONG_START,
    S_LONG_CAPTURE,
    S_LONG_WAIT,
    S_LONG_LOCK,
    S_LONG_RELEASE,
    S_LONG_DRAIN,
    S_FINISH
  } state_e;

  state_e                          state_r;
  logic          [  PRN_COUNT-1:0] prn_mask_r;
  coherent_e                       coherent_r;
  logic          [    RATIO_W-1:0] ratio_r;
  logic                            refine_enable_r;
  logic                            xcorr_enable_r;
  logic          [    GUARD_W-1:0] guard_r;
  logic          [   MARGIN_W-1:0] margin_r;
  logic          [  PRN_COUNT-1:0] refined_r;

  // Cross-correlation check
  logic                            ctrl_job_valid;
  acq_tag_t                        ctrl_job;
  logic                            ctrl_job_fire;
  logic                            xcorr_start;
  logic                            start_accepted;
  logic                            in_xcorr_r;
  logic                            xcorr_done;
  logic                            xcorr_busy;
  logic                            xcorr_job_valid;
  acq_tag_t                        xcorr_job;
  logic                            xcorr_job_ready;
  logic          [      PRN_W-1:0] xcorr_peek_prn;
  logic                            xcorr_write;
  logic          [      PRN_W-1:0] xcorr_write_prn;
  acq_result_t                     xcorr_write_entry;
  logic          [ BIN_HALF_W-1:0] half_r;
  logic          [   NONCOH_W-1:0] last_block_r;
  logic          [            3:0] per_capture_r;
  logic          [            3:0] capture_blocks_r;

  // Long integration over captures a whole number of ms apart
  logic                            long_r;
  logic                            capture_ready_r;
  logic                            capture_end;
  logic          [ACQ_INDEX_W-1:0] drift_r;
  state_e                          return_r;
  state_e                          after_release_r;
  logic          [     FREQ_W-1:0] step_r;
  logic          [     FREQ_W-1:0] refine_step_r;
  logic          [   SUBBIN_W-1:0] sub_count_r;
  logic          [     FREQ_W-1:0] sub_step_r;
  logic          [     FREQ_W-1:0] sub_offset_r;
  logic          [   SUBBIN_W-1:0] sub_r;
  logic                            last_sub;
  subbin_plan_t                    plan;
  logic signed   [     FREQ_W-1:0] first_freq_r;
  logic          [ BIN_HALF_W-1:0] setup_count_r;
  logic                            abort_r;
  logic                            aborted_r;
  logic                            capture_error_r;
  logic                            saturated_r;

  // Job iterator
  logic          [      PRN_W-1:0] prn_r;
  logic          [      BIN_W-1:0] bin_r;
  logic          [   NONCOH_W-1:0] block_r;
  logic signed   [     FREQ_W-1:0] freq_r;
  logic                            code_next_r;
  logic          [  PRN_COUNT-1:0] detected_r;
  logic          [        PRN_W:0] detected_count_r;
  logic                            last_block;
  logic                            last_bin;
  logic                            job_fire;
  logic                            next_found;
  logic          [      PRN_W-1:0] next_prn;
  logic          [  PRN_COUNT-1:0] walk_mask;
  logic signed   [     FREQ_W-1:0] refine_freq;
  logic                            drained;

  logic          [      PRN_W-1:0] next_prn_detected;
  logic                            cell_issued;
  logic signed   [     FREQ_W-1:0] drift_frequency_r;
  sample_index_t                   cell_start;
  logic                            decide_write;
  logic          [      PRN_W-1:0] decide_write_prn;
  acq_result_t                     decide_write_entry;
  logic          [      PRN_W-1:0] decide_peek_prn;


  // Blocks per cell, limited to one capture
  function automatic logic [3:0] block_limit(coherent_e coherent);
    case (coherent)
      COHERENT_1MS: return 4'd10;
      COHERENT_2MS: return 4'd5;
      COHERENT_5MS: return 4'd2;
      default:      return 4'd1;
    endcase
  endfunction

  // Drain state of an issue state
  function automatic state_e drain_state(state_e state);
    case (state)
      S_SEARCH: return S_SEARCH_DRAIN;
      S_REFINE: return S_REFINE_DRAIN;
      default:  return S_REMEASURE_DRAIN;
    endcase
  endfunction

  // Lowest PRN after prn_r in the walk mask, or from PRN 1 when the search begins
  assign walk_mask = state_r == S_REFINE || state_r == S_REMEASURE ? detected_r : prn_mask_r;

  always_comb begin
    next_found = 1'b0;
    next_prn   = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (walk_mask[prn] && (PRN_W'(prn) > prn_r || state_r == S_LOCK || state_r == S_LONG_START)) begin
        next_found = 1'b1;
        next_prn   = PRN_W'(prn);
      end
    end
  end

  // Search state
  assign last_block = block_r == last_block_r;
  assign plan = subbin_plan(i_cfg.coherent, i_cfg.doppler_step);
  assign last_sub = sub_r == sub_count_r - SUBBIN_W'(1);
  assign last_bin = state_r == S_REMEASURE ? 1'b1 : state_r == S_REFINE ? bin_r == BIN_W'(REFINE_CELLS - 1)
      : bin_r == {half_r, 1'b0} && last_sub;
  assign job_fire = o_job_valid && i_job_ready;
  assign ctrl_job_fire = ctrl_job_valid && i_job_ready;

  assign o_issue_peek_prn = prn_r;

  always_comb begin
    case (bin_r[1:0])
      2'd0: refine_freq = i_issue_frequency - 2 * $signed(refine_step_r);
      2'd1: refine_freq = i_issue_frequency - $signed(refine_step_r);
      2'd2: refine_freq = i_issue_frequency + $signed(refine_step_r);
      default: refine_freq = i_issue_frequency + 2 * $signed(refine_step_r);
    endcase
  end

  assign ctrl_job_valid = (state_r == S_SEARCH || state_r == S_REFINE || state_r == S_REMEASURE)
      && !abort_r
      && (!long_r || code_next_r || capture_ready_r)
      && (i_issue_ready || code_next_r || state_r == S_SEARCH);

  always_comb begin
    ctrl_job = '0;
    ctrl_job.code = code_next_r;
    ctrl_job.refine = state_r == S_REFINE;
    ctrl_job.remeasure = state_r == S_REMEASURE;
    ctrl_job.prn = prn_r;
    ctrl_job.bin = bin_r;
    ctrl_job.frequency = state_r == S_REFINE ? refine_freq
        : state_r == S_REMEASURE ? i_issue_frequency : freq_r;
    ctrl_job.block = long_r ? NONCOH_W'(capture_blocks_r) : block_r;
    ctrl_job.offset = long_r ? drift_r : '0;
    ctrl_job.first_block = block_r == '0;
    ctrl_job.last_block = last_block;
    ctrl_job.first_cell = bin_r == '0 && sub_r == '0;
    ctrl_job.last_cell = last_bin;
  end

  assign xcorr_job_ready = i_job_ready;
  assign o_job_valid = state_r == S_XCORR ? xcorr_job_valid : ctrl_job_valid;
  assign o_job = state_r == S_XCORR ? xcorr_job : ctrl_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      return_r <= S_SEARCH;
      after_release_r <= S_LONG_CAPTURE;
      abort_r <= 1'b0;
      aborted_r <= 1'b0;
      capture_error_r <= 1'b0;
      code_next_r <= 1'b0;
      prn_r <= '0;
      bin_r <= '0;
      sub_r <= '0;
      block_r <= '0;
      setup_count_r <= '0;
      o_snap_capture <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_snap_capture <= 1'b0;
      o_done <= 1'b0;
      if (i_abort && state_r != S_IDLE) begin
        abort_r <= 1'b1;
      end
      case (state_r)
        S_IDLE: begin
          if (start_accepted) begin
            state_r <= S_SETUP;
            abort_r <= 1'b0;
            aborted_r <= 1'b0;
            capture_error_r <= 1'b0;
            setup_count_r <= i_cfg.bin_half_count > BIN_HALF_W'(BIN_HALF_MAX) ?
                BIN_HALF_W'(BIN_HALF_MAX) : i_cfg.bin_half_count;
          end
        end

        // Walk the center down to the lowest cell
        S_SETUP: begin
          if (abort_r) begin
            state_r <= S_FINISH;
          end else if (setup_count_r != '0) begin
            setup_count_r <= setup_count_r - BIN_HALF_W'(1);
          end else begin
            state_r <= long_r ? S_LONG_START : S_CAPTURE;
          end
        end

        S_CAPTURE: begin
          if (abort_r) begin
            state_r <= S_FINISH;
          end else if (i_bb_valid && !i_snap_busy) begin
            o_snap_capture <= 1'b1;
            state_r <= S_CAPTURE_WAIT;
          end
        end

        S_CAPTURE_WAIT: begin
          if (abort_r) begin
            state_r <= S_FINISH;
          end else if (i_snap_refused) begin
            capture_error_r <= 1'b1;
            state_r <= S_CAPTURE;
          end else if (i_snap_done) begin
            state_r <= S_LOCK;
          end
        end

        S_LOCK: begin
          if (abort_r) begin
            state_r <= S_FINISH;
          end else if (i_snap_read_granted) begin
            prn_r <= next_prn;
            bin_r <= '0;
            sub_r <= '0;
            block_r <= '0;
            code_next_r <= 1'b1;
            state_r <= prn_mask_r == '0 ? S_FINISH : S_SEARCH;
          end
        end

        S_LONG_START: begin
          prn_r <= next_prn;
          bin_r <= '0;
          sub_r <= '0;
          block_r <= '0;
          code_next_r <= 1'b1;
          state_r <= prn_mask_r == '0 || abort_r ? S_FINISH : S_SEARCH;
        end

        // Capture the next 10 ms of the cell, a whole number of ms after its first capture
        S_LONG_CAPTURE: begin
          if (abort_r) begin
            state_r <= drain_state(return_r);
          end else if (i_bb_valid && !i_snap_busy) begin
            o_snap_capture <= 1'b1;
            state_r <= S_LONG_WAIT;
          end
        end

        // A refused capture after the first one loses the spacing, so the cell starts again
        S_LONG_WAIT: begin
          if (abort_r) begin
            state_r <= drain_state(return_r);
          end else if (i_snap_refused) begin
            capture_error_r <= 1'b1;
            block_r <= '0;
            state_r <= S_LONG_CAPTURE;
          end else if (i_snap_done) begin
            state_r <= S_LONG_LOCK;
          end
        end

        S_LONG_LOCK: begin
          if (abort_r) begin
            state_r <= drain_state(return_r);
          end else if (i_snap_read_granted) begin
            state_r <= return_r;
          end
        end

        // Keep the lock until the feeder has read every block of the capture
        S_LONG_RELEASE: begin
          if (i_pipeline_idle) begin
            state_r <= after_release_r;
          end
        end

        // Decide the cell before the next one starts capturing
        S_LONG_DRAIN: begin
          if (drained) begin
            state_r <= return_r;
          end
        end

        S_SEARCH, S_REFINE, S_REMEASURE: begin
          if (long_r && !abort_r && !code_next_r && !capture_ready_r) begin
            return_r <= state_r;
            state_r  <= S_LONG_CAPTURE;
          end else if (abort_r) begin
            state_r <= drain_state(state_r);
          end else if (ctrl_job_fire) begin
            if (code_next_r) begin
              code_next_r <= 1'b0;
            end else if (!last_block) begin
              block_r <= block_r + NONCOH_W'(1);
            end else begin
              block_r <= '0;
              if (state_r == S_SEARCH && !last_sub) begin
                sub_r <= sub_r + SUBBIN_W'(1);
              end else if (!last_bin) begin
                sub_r <= '0;
                bin_r <= bin_r + BIN_W'(1);
              end else begin
                sub_r <= '0;
                bin_r <= '0;
                prn_r <= next_prn;
                code_next_r <= 1'b1;
                if (!next_found) begin
                  state_r <= drain_state(state_r);
                end
              end
            end
            if (!code_next_r && capture_end) begin
              state_r <= S_LONG_RELEASE;
              after_release_r <= !last_block ? S_LONG_CAPTURE
                  : last_bin && !next_found ?
                      (drain_state(
                  state_r
              )) : S_LONG_DRAIN;
            end
          end
        end

        // Wait for every issued cell to be decided
        S_SEARCH_DRAIN: begin
          if (drained) begin
            if (abort_r) begin
              state_r <= S_FINISH;
            end else if (refine_enable_r && detected_r != '0) begin
              state_r <= S_REFINE;
              prn_r <= next_prn_detected;
              bin_r <= '0;
              sub_r <= '0;
              block_r <= '0;
              code_next_r <= 1'b1;
            end else if (long_r && detected_r != '0) begin
              state_r <= S_REMEASURE;
              prn_r <= next_prn_detected;
              bin_r <= '0;
              sub_r <= '0;
              block_r <= '0;
              code_next_r <= 1'b1;
            end else begin
              state_r <= xcorr_enable_r ? S_XCORR : S_FINISH;
            end
          end
        end

        S_REFINE_DRAIN: begin
          if (drained) begin
            if (abort_r) begin
              state_r <= S_FINISH;
            end else if (long_r) begin
              state_r <= S_REMEASURE;
              prn_r <= next_prn_detected;
              bin_r <= '0;
              sub_r <= '0;
              block_r <= '0;
              code_next_r <= 1'b1;
            end else begin
              state_r <= xcorr_enable_r ? S_XCORR : S_FINISH;
            end
          end
        end

        S_REMEASURE_DRAIN: begin
          if (drained) begin
            state_r <= xcorr_enable_r && !abort_r ? S_XCORR : S_FINISH;
          end
        end

        S_XCORR: begin
          if (xcorr_done) begin
            state_r <= S_FINISH;
          end
        end

        S_FINISH: begin
          aborted_r <= abort_r;
          abort_r <= 1'b0;
          o_done <= 1'b1;
          state_r <= S_IDLE;
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  // First detected PRN for phase 2

  always_comb begin
    next_prn_detected = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (detected_r[prn]) begin
        next_prn_detected = PRN_W'(prn);
      end
    end
  end

  // Reset the settings that drive outputs, so every port is known after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coherent_r <= COHERENT_1MS;
      long_r <= 1'b0;
      last_block_r <= '0;
      per_capture_r <= 4'd10;
    end else if (start_accepted) begin
      coherent_r <= i_cfg.coherent;
      long_r <= NONCOH_W'(i_cfg.noncoherent_minus_one) >= NONCOH_W'(block_limit(i_cfg.coherent));
      last_block_r <= i_cfg.noncoherent_minus_one;
      per_capture_r <= block_limit(i_cfg.coherent);
    end
  end

  // Settings of this search
  always_ff @(posedge i_clk) begin
    if (start_accepted) begin
      prn_mask_r <= i_cfg.prn_mask;
      ratio_r <= i_cfg.detect_ratio;
      refine_enable_r <= i_cfg.refine_enable;
      xcorr_enable_r <= i_cfg.xcorr_enable;
      guard_r <= i_cfg.guard_steps;
      margin_r <= i_cfg.xcorr_margin;
      half_r <= i_cfg.bin_half_count > BIN_HALF_W'(BIN_HALF_MAX) ?
          BIN_HALF_W'(BIN_HALF_MAX) : i_cfg.bin_half_count;
      step_r <= doppler_step_size(i_cfg.doppler_step);
      refine_step_r <= plan.refine;
      sub_count_r <= plan.count;
      sub_step_r <= plan.spacing;
      sub_offset_r <= plan.offset;
      first_freq_r <= i_cfg.doppler_center;
    end else if (state_r == S_SETUP) begin
      first_freq_r <= first_freq_r - $signed(setup_count_r != '0 ? step_r : sub_offset_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_LOCK || state_r == S_LONG_START) begin
      freq_r <= first_freq_r;
    end else if ((state_r == S_SEARCH) && ctrl_job_fire && !code_next_r && last_block) begin
      freq_r <= last_bin ? first_freq_r : freq_r + $signed(sub_step_r);
    end
  end

  // Capture request
  assign o_snap_ms = long_r ? 4'd10 : 4'((last_block_r + NONCOH_W'(1)) * NONCOH_W'(coherent_ms(
      coherent_r
  )));
  assign o_coherent = coherent_r;

  // Release a requested capture on abort, in case it still waits for its start sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_cancel <= 1'b0;
    end else begin
      o_snap_cancel <= abort_r && (state_r == S_CAPTURE_WAIT || state_r == S_LONG_WAIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_read_lock <= 1'b0;
    end else begin
      o_snap_read_lock <= long_r ? capture_ready_r || state_r inside {S_LONG_LOCK, S_LONG_RELEASE}
          : state_r inside {S_LOCK, S_SEARCH, S_SEARCH_DRAIN, S_REFINE, S_REFINE_DRAIN, S_XCORR};
    end
  end

  // Capture scheduling and long integration
  assign cell_issued = ctrl_job_fire && !code_next_r && last_block;

  // Register the drift operand to keep the state decode and the refine add out of the multiplier
  // stage. Its inputs settle at least one capture before S_LONG_LOCK takes the product.
  always_ff @(posedge i_clk) begin
    drift_frequency_r <= return_r == S_REFINE ? refine_freq
        : return_r == S_REMEASURE ? i_issue_frequency : freq_r;
  end

  mrl_acq_capture u_capture (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (start_accepted),
      .i_abort            (abort_r),
      .i_long             (long_r),
      .i_per_capture      (per_capture_r),
      .i_bb_valid         (i_bb_valid),
      .i_bb_index         (i_bb_index),
      .i_snap_busy        (i_snap_busy),
      .i_snap_refused     (i_snap_refused),
      .i_snap_read_granted(i_snap_read_granted),
      .i_in_capture       (state_r == S_CAPTURE),
      .i_in_long_capture  (state_r == S_LONG_CAPTURE),
      .i_in_long_wait     (state_r == S_LONG_WAIT),
      .i_in_long_lock     (state_r == S_LONG_LOCK),
      .i_block_issued     (ctrl_job_fire && !code_next_r),
      .i_last_block       (last_block),
      .i_drift_frequency  (drift_frequency_r),
      .o_snap_start_index (o_snap_start_index),
      .o_cell_start       (cell_start),
      .o_capture_ready    (capture_ready_r),
      .o_capture_end      (capture_end),
      .o_capture_blocks   (capture_blocks_r),
      .o_drift            (drift_r)
  );

  // Cell decisions
  logic [  PRN_W-1:0] floor_prn;
  logic [POWER_W-1:0] entry_floor;

  mrl_acq_decide u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start_accepted),
      .i_ratio         (ratio_r),
      .i_xcorr_enable  (xcorr_enable_r),
      .i_cell_start    (cell_start),
      .i_cell_issued   (cell_issued),
      .i_pipeline_idle (i_pipeline_idle),
      .i_cell_valid    (i_cell_valid),
      .i_cell_tag      (i_cell_tag),
      .i_peak_index    (i_peak_index),
      .i_peak          (i_peak),
      .i_second        (i_second),
      .i_before        (i_before),
      .i_after         (i_after),
      .i_exponent      (i_exponent),
      .i_floor         (i_floor),
      .i_floor_prn     (floor_prn),
      .o_entry_floor   (entry_floor),
      .o_detected      (detected_r),
      .o_detected_count(detected_count_r),
      .o_refined       (refined_r),
      .o_drained       (drained),
      .o_clear         (o_clear),
      .o_write         (decide_write),
      .o_write_prn     (decide_write_prn),
      .o_write_entry   (decide_write_entry),
      .o_peek_prn      (decide_peek_prn),
      .i_peek_fresh    (i_peek_fresh),
      .i_peek          (i_decide_peek)
  );

  assign o_decide_peek_prn = state_r == S_XCORR ? xcorr_peek_prn : decide_peek_prn;
  assign o_write = state_r == S_XCORR ? xcorr_write : decide_write;
  assign o_write_prn = state_r == S_XCORR ? xcorr_write_prn : decide_write_prn;
  assign o_write_entry = state_r == S_XCORR ? xcorr_write_entry : decide_write_entry;

  // Start the check in the first cycle of S_XCORR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_xcorr_r <= 1'b0;
    end else begin
      in_xcorr_r <= state_r == S_XCORR;
    end
  end

  assign xcorr_start = state_r == S_XCORR && !in_xcorr_r;

  // Phase 1 candidates of every PRN
  logic                        cand_read;
  logic [CANDIDATE_ADDR_W-1:0] cand_address;
  logic [                63:0] cand_data;
  logic [          FREQ_W-1:0] uncertainty_r;

  mrl_acq_cand u_cand (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ratio(ratio_r),
      .i_cell_valid  (i_cell_valid && !i_cell_tag.replica && !i_cell_tag.refine
          && !i_cell_tag.remeasure),
      .i_cell_tag(i_cell_tag),
      .i_peak_index(i_peak_index),
      .i_peak(i_peak),
      .i_second(i_second),
      .i_before(i_before),
      .i_after(i_after),
      .i_exponent(i_exponent),
      .i_floor(i_floor),
      .i_read(cand_read),
      .i_read_address(cand_address),
      .o_read_data(cand_data)
  );

  // Frequency uncertainty of a strong PRN, half the phase 2 offset or half the cell spacing
  always_ff @(posedge i_clk) begin
    uncertainty_r <= refine_enable_r ? refine_step_r >> 1 : sub_step_r >> 1;
  end

  mrl_acq_xcorr u_xcorr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (xcorr_start),
      .i_abort        (abort_r),
      .i_guard_steps  (guard_r),
      .i_margin       (margin_r),
      .i_uncertainty  (uncertainty_r),
      .i_refined      (refined_r),
      .i_pipeline_idle(i_pipeline_idle),
      .o_done         (xcorr_done),
      .o_busy         (xcorr_busy),
      .o_job_valid    (xcorr_job_valid),
      .o_job          (xcorr_job),
      .i_job_ready    (xcorr_job_ready),
      .i_cell_valid   (i_cell_valid && i_cell_tag.replica),
      .i_cell_tag     (i_cell_tag),
      .i_peak         (i_peak),
      .i_exponent     (i_exponent),
      .i_probe        (i_probe),
      .o_cand_read    (cand_read),
      .o_cand_address (cand_address),
      .i_cand_data    (cand_data),
      .o_floor_prn    (floor_prn),
      .i_entry_floor  (entry_floor),
      .o_peek_prn     (xcorr_peek_prn),
      .i_peek_fresh   (i_peek_fresh),
      .i_peek         (i_decide_peek),
      .o_write        (xcorr_write),
      .o_write_prn    (xcorr_write_prn),
      .o_write_entry  (xcorr_write_entry)
  );

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= 1'b0;
    end else if (start_accepted) begin
      saturated_r <= 1'b0;
    end else if (i_saturated) begin
      saturated_r <= 1'b1;
    end
  end

  // Hold o_busy through the o_done cycle, so a start is taken only after it
  assign o_busy = state_r != S_IDLE || o_done;
  assign start_accepted = state_r == S_IDLE && !o_done && i_start;

  always_comb begin
    o_status = '0;
    o_status.busy = o_busy;
    o_status.aborted = aborted_r;
    o_status.capture_error = capture_error_r;
    o_status.saturated = saturated_r;
    case (state_r)
      S_IDLE, S_FINISH: o_status.phase = ACQ_PHASE_IDLE;
      S_SETUP, S_CAPTURE, S_CAPTURE_WAIT, S_LOCK: o_status.phase = ACQ_PHASE_CAPTURE;
      S_SEARCH, S_SEARCH_DRAIN: o_status.phase = ACQ_PHASE_SEARCH;
      S_XCORR: o_status.phase = ACQ_PHASE_XCORR;
      S_REMEASURE, S_REMEASURE_DRAIN: o_status.phase = ACQ_PHASE_REMEASURE;
      S_LONG_START: o_status.phase = ACQ_PHASE_CAPTURE;
      S_LONG_CAPTURE, S_LONG_WAIT, S_LONG_LOCK, S_LONG_RELEASE, S_LONG_DRAIN:
      o_status.phase = return_r == S_REFINE ? ACQ_PHASE_REFINE
          : return_r == S_REMEASURE ? ACQ_PHASE_REMEASURE : ACQ_PHASE_SEARCH;
      default: o_status.phase = ACQ_PHASE_REFINE;
    endcase
    o_status.prn = prn_r;
    o_status.bin = bin_r;
    o_status.detected_count = detected_count_r;
  end

  // Every cell job follows the code job of its own PRN, with no other code job in between
  logic             code_issued_r;
  logic [PRN_W-1:0] code_prn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_issued_r <= 1'b0;
    end else if (job_fire && o_job.code) begin
      code_issued_r <= 1'b1;
    end else if (state_r == S_FINISH) begin
      code_issued_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_fire && o_job.code) begin
      code_prn_r <= o_job.prn;
    end
  end

`ifdef FORMAL
  logic formal_past_valid_r = 1'b0;

  always_ff @(posedge i_clk) begin
    formal_past_valid_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (!formal_past_valid_r) begin
      assume (!i_rst_n);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(job_fire && !o_job.code && !(code_issued_r && code_prn_r == o_job.prn)));
      assert (!((state_r == S_SEARCH || state_r == S_REFINE || state_r == S_REMEASURE) && !code_next_r
          && !(code_issued_r && code_prn_r == prn_r)));
      assert (!(state_r inside {S_LONG_CAPTURE, S_LONG_WAIT, S_LONG_LOCK, S_LONG_RELEASE,
          S_LONG_DRAIN} && !code_next_r && !(code_issued_r && code_prn_r == prn_r)));
      assert (!(state_r == S_IDLE && code_issued_r));
      assert (state_r <= S_FINISH);
      assert (return_r == S_SEARCH || return_r == S_REFINE || return_r == S_REMEASURE);
      assert (!(state_r == S_LONG_RELEASE) || after_release_r inside {S_LONG_CAPTURE, S_LONG_DRAIN,
          S_SEARCH_DRAIN, S_REFINE_DRAIN, S_REMEASURE_DRAIN});
      assert (!(xcorr_busy && state_r != S_XCORR));
      assert (!(state_r == S_XCORR && xcorr_job_valid && !xcorr_job.code
          && !(code_issued_r && code_prn_r == xcorr_job.prn)));
      assert (!(state_r == S_XCORR && u_xcorr.holds_code
          && !(code_issued_r && code_prn_r == u_xcorr.held_code_prn)));
      cover (job_fire && !o_job.code && o_job.prn != '0);
    end
  end
`elsif SYNTHESIS
`else
  a_xcorr_inside_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xcorr_busy |-> state_r == S_XCORR);

  a_cell_after_own_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_fire && !o_job.code |-> code_issued_r && code_prn_r == o_job.prn);
`endif

endmodule
