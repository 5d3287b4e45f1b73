// Acquisition sequencer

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

  // Settings of this search
  logic          [  PRN_COUNT-1:0] prn_mask_r;
  logic          [    RATIO_W-1:0] ratio_r;
  logic                            refine_enable_r;
  logic                            xcorr_enable_r;
  logic          [    GUARD_W-1:0] guard_r;
  logic          [   MARGIN_W-1:0] margin_r;
  logic          [     FREQ_W-1:0] uncertainty_r;
  logic          [            3:0] per_capture_r;
  logic          [            3:0] capture_blocks_r;

  // Cross-correlation check
  logic                            ctrl_job_valid;
  acq_tag_t                        ctrl_job;
  logic                            ctrl_job_fire;
  logic                            start_accepted;
  logic                            xcorr_done;
  logic                            xcorr_busy;
  logic                            xcorr_job_valid;
  acq_tag_t                        xcorr_job;

  // Long integration over captures a whole number of ms apart
  logic                            long_r;
  logic                            capture_ready_r;
  logic                            capture_end;
  logic          [ACQ_INDEX_W-1:0] drift_r;
  state_e                          return_r;
  state_e                          after_release_r;
  logic          [   SUBBIN_W-1:0] sub_r;
  logic                            last_sub;
  logic          [ BIN_HALF_W-1:0] setup_count_r;
  logic                            abort_r;
  logic                            aborted_r;
  logic                            capture_error_r;
  logic                            saturated_r;

  // Job iterator
  logic          [      PRN_W-1:0] prn_r;
  logic          [      BIN_W-1:0] bin_r;
  logic          [   NONCOH_W-1:0] block_r;
  logic                            code_next_r;
  logic          [  PRN_COUNT-1:0] detected_r;
  logic          [        PRN_W:0] detected_count_r;
  logic                            last_block;
  logic                            last_bin;
  logic                            job_fire;
  logic                            next_found;
  logic          [      PRN_W-1:0] next_prn;
  logic                            drained;

  logic          [      PRN_W-1:0] next_prn_detected;
  logic                            cell_issued;
  logic signed   [     FREQ_W-1:0] drift_frequency_r;
  sample_index_t                   cell_start;

  // Drain state of an issue state
  function automatic state_e drain_state(state_e state);
    case (state)
      S_SEARCH: return S_SEARCH_DRAIN;
      S_REFINE: return S_REFINE_DRAIN;
      default:  return S_REMEASURE_DRAIN;
    endcase
  endfunction

  // Search state
  assign job_fire = o_job_valid && i_job_ready;
  assign ctrl_job_fire = ctrl_job_valid && i_job_ready;

  assign o_issue_peek_prn = prn_r;

  assign ctrl_job_valid = (state_r == S_SEARCH || state_r == S_REFINE || state_r == S_REMEASURE)
      && !abort_r
      && (!long_r || code_next_r || capture_ready_r)
      && (i_issue_ready || code_next_r || state_r == S_SEARCH);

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

  // Settings of this search, its cell grid and the job tags
  mrl_acq_plan u_plan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (start_accepted),
      .i_setup           (state_r == S_SETUP),
      .i_setup_more      (setup_count_r != '0),
      .i_first_cell      (state_r == S_LOCK || state_r == S_LONG_START),
      .i_next_cell       ((state_r == S_SEARCH) && ctrl_job_fire && !code_next_r && last_block),
      .i_code_next       (code_next_r),
      .i_prn             (prn_r),
      .i_bin             (bin_r),
      .i_sub             (sub_r),
      .i_block           (block_r),
      .i_capture_blocks  (capture_blocks_r),
      .i_drift           (drift_r),
      .i_detected        (detected_r),
      .i_issue_frequency (i_issue_frequency),
      .i_job_refine      (state_r == S_REFINE),
      .i_job_remeasure   (state_r == S_REMEASURE),
      .i_return_refine   (return_r == S_REFINE),
      .i_return_remeasure(return_r == S_REMEASURE),
      .o_last_block      (last_block),
      .o_last_sub        (last_sub),
      .o_last_bin        (last_bin),
      .o_next_found      (next_found),
      .o_next_prn        (next_prn),
      .o_first_detected  (next_prn_detected),
      .o_job             (ctrl_job),
      .o_drift_frequency (drift_frequency_r),
      .o_coherent        (o_coherent),
      .o_snap_ms         (o_snap_ms),
      .o_long            (long_r),
      .o_per_capture     (per_capture_r),
      .o_prn_mask        (prn_mask_r),
      .o_ratio           (ratio_r),
      .o_refine_enable   (refine_enable_r),
      .o_xcorr_enable    (xcorr_enable_r),
      .o_guard           (guard_r),
      .o_margin          (margin_r),
      .o_uncertainty     (uncertainty_r)
  );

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

  // Cell decisions, candidates and the cross-correlation check
  mrl_acq_judge u_judge (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start_accepted),
      .i_abort          (abort_r),
      .i_ratio          (ratio_r),
      .i_xcorr_enable   (xcorr_enable_r),
      .i_guard_steps    (guard_r),
      .i_margin         (margin_r),
      .i_uncertainty    (uncertainty_r),
      .i_in_xcorr       (state_r == S_XCORR),
      .i_pipeline_idle  (i_pipeline_idle),
      .i_cell_start     (cell_start),
      .i_cell_issued    (cell_issued),
      .o_detected       (detected_r),
      .o_detected_count (detected_count_r),
      .o_drained        (drained),
      .o_xcorr_done     (xcorr_done),
      .o_xcorr_busy     (xcorr_busy),
      .o_xcorr_job_valid(xcorr_job_valid),
      .o_xcorr_job      (xcorr_job),
      .i_job_ready      (i_job_ready),
      .i_cell_valid     (i_cell_valid),
      .i_cell_tag       (i_cell_tag),
      .i_peak_index     (i_peak_index),
      .i_peak           (i_peak),
      .i_second         (i_second),
      .i_before         (i_before),
      .i_after          (i_after),
      .i_exponent       (i_exponent),
      .i_floor          (i_floor),
      .i_probe          (i_probe),
      .o_clear          (o_clear),
      .o_write          (o_write),
      .o_write_prn      (o_write_prn),
      .o_write_entry    (o_write_entry),
      .o_peek_prn       (o_decide_peek_prn),
      .i_peek_fresh     (i_peek_fresh),
      .i_peek           (i_decide_peek)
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
      assert (!(state_r == S_XCORR && u_judge.u_xcorr.holds_code
          && !(code_issued_r && code_prn_r == u_judge.u_xcorr.held_code_prn)));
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
