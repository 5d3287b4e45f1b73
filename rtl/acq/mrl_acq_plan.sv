// Search settings, cell grid and job tags

module mrl_acq_plan
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  acq_cfg_t                      i_cfg,
    input  logic                          i_start,
    // cell walk of the sequencer
    input  logic                          i_setup,
    input  logic                          i_setup_more,
    input  logic                          i_first_cell,
    input  logic                          i_next_cell,
    input  logic                          i_code_next,
    input  logic        [      PRN_W-1:0] i_prn,
    input  logic        [      BIN_W-1:0] i_bin,
    input  logic        [   SUBBIN_W-1:0] i_sub,
    input  logic        [   NONCOH_W-1:0] i_block,
    input  logic        [            3:0] i_capture_blocks,
    input  logic        [ACQ_INDEX_W-1:0] i_drift,
    input  logic        [  PRN_COUNT-1:0] i_detected,
    input  logic signed [     FREQ_W-1:0] i_issue_frequency,
    input  logic                          i_job_refine,
    input  logic                          i_job_remeasure,
    input  logic                          i_return_refine,
    input  logic                          i_return_remeasure,
    output logic                          o_last_block,
    output logic                          o_last_sub,
    output logic                          o_last_bin,
    output logic                          o_next_found,
    output logic        [      PRN_W-1:0] o_next_prn,
    output logic        [      PRN_W-1:0] o_first_detected,
    output acq_tag_t                      o_job,
    output logic signed [     FREQ_W-1:0] o_drift_frequency,
    // settings of this search
    output coherent_e                     o_coherent,
    output logic        [            3:0] o_snap_ms,
    output logic                          o_long,
    output logic        [            3:0] o_per_capture,
    output logic        [  PRN_COUNT-1:0] o_prn_mask,
    output logic        [    RATIO_W-1:0] o_ratio,
    output logic                          o_refine_enable,
    output logic                          o_xcorr_enable,
    output logic        [    GUARD_W-1:0] o_guard,
    output logic        [   MARGIN_W-1:0] o_margin,
    output logic        [     FREQ_W-1:0] o_uncertainty
);

  localparam int REFINE_CELLS = 4;

  coherent_e                     coherent_r;
  logic                          long_r;
  logic         [  NONCOH_W-1:0] last_block_r;
  logic         [           3:0] per_capture_r;
  logic         [ PRN_COUNT-1:0] prn_mask_r;
  logic         [   RATIO_W-1:0] ratio_r;
  logic                          refine_enable_r;
  logic                          xcorr_enable_r;
  logic         [   GUARD_W-1:0] guard_r;
  logic         [  MARGIN_W-1:0] margin_r;
  logic         [BIN_HALF_W-1:0] half_r;
  logic         [    FREQ_W-1:0] step_r;
  logic         [    FREQ_W-1:0] refine_step_r;
  logic         [  SUBBIN_W-1:0] sub_count_r;
  logic         [    FREQ_W-1:0] sub_step_r;
  logic         [    FREQ_W-1:0] sub_offset_r;
  subbin_plan_t                  plan;
  logic signed  [    FREQ_W-1:0] first_freq_r;
  logic signed  [    FREQ_W-1:0] freq_r;
  logic signed  [    FREQ_W-1:0] refine_freq;
  logic signed  [    FREQ_W-1:0] drift_frequency_r;
  logic         [    FREQ_W-1:0] uncertainty_r;

  // Blocks per cell, limited to one capture
  function automatic logic [3:0] block_limit(coherent_e coherent);
    case (coherent)
      COHERENT_1MS: return 4'd10;
      COHERENT_2MS: return 4'd5;
      COHERENT_5MS: return 4'd2;
      default:      return 4'd1;
    endcase
  endfunction

  assign plan = subbin_plan(i_cfg.coherent, i_cfg.doppler_step);

  // Four cells around the phase 1 frequency in phase 2
  always_comb begin
    case (i_bin[1:0])
      2'd0: refine_freq = i_issue_frequency - 2 * $signed(refine_step_r);
      2'd1: refine_freq = i_issue_frequency - $signed(refine_step_r);
      2'd2: refine_freq = i_issue_frequency + $signed(refine_step_r);
      default: refine_freq = i_issue_frequency + 2 * $signed(refine_step_r);
    endcase
  end

  // Reset the settings that drive outputs, so every port is known after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coherent_r <= COHERENT_1MS;
      long_r <= 1'b0;
      last_block_r <= '0;
      per_capture_r <= 4'd10;
    end else if (i_start) begin
      coherent_r <= i_cfg.coherent;
      long_r <= NONCOH_W'(i_cfg.noncoherent_minus_one) >= NONCOH_W'(block_limit(i_cfg.coherent));
      last_block_r <= i_cfg.noncoherent_minus_one;
      per_capture_r <= block_limit(i_cfg.coherent);
    end
  end

  // Settings of this search
  always_ff @(posedge i_clk) begin
    if (i_start) begin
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
    end else if (i_setup) begin
      first_freq_r <= first_freq_r - $signed(i_setup_more ? step_r : sub_offset_r);
    end
  end

  // Walk the cells of phase 1 from the lowest
  always_ff @(posedge i_clk) begin
    if (i_first_cell) begin
      freq_r <= first_freq_r;
    end else if (i_next_cell) begin
      freq_r <= o_last_bin ? first_freq_r : freq_r + $signed(sub_step_r);
    end
  end

  // Lowest PRN after the current one in the walk mask, or from PRN 1 when the search begins
  logic [PRN_COUNT-1:0] walk_mask;

  assign walk_mask = i_job_refine || i_job_remeasure ? i_detected : prn_mask_r;

  always_comb begin
    o_next_found = 1'b0;
    o_next_prn   = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (walk_mask[prn] && (PRN_W'(prn) > i_prn || i_first_cell)) begin
        o_next_found = 1'b1;
        o_next_prn   = PRN_W'(prn);
      end
    end
  end

  // First detected PRN for phase 2
  always_comb begin
    o_first_detected = '0;
    for (int prn = PRN_COUNT - 1; prn >= 0; prn--) begin
      if (i_detected[prn]) begin
        o_first_detected = PRN_W'(prn);
      end
    end
  end

  // Last block, sub-bin and cell of the walk
  assign o_last_block = i_block == last_block_r;
  assign o_last_sub = i_sub == sub_count_r - SUBBIN_W'(1);
  assign o_last_bin = i_job_remeasure ? 1'b1 : i_job_refine ? i_bin == BIN_W'(REFINE_CELLS - 1)
      : i_bin == {half_r, 1'b0} && o_last_sub;

  // Tag of a sequencer job
  always_comb begin
    o_job = '0;
    o_job.code = i_code_next;
    o_job.refine = i_job_refine;
    o_job.remeasure = i_job_remeasure;
    o_job.prn = i_prn;
    o_job.bin = i_bin;
    o_job.frequency = i_job_refine ? refine_freq : i_job_remeasure ? i_issue_frequency : freq_r;
    o_job.block = long_r ? NONCOH_W'(i_capture_blocks) : i_block;
    o_job.offset = long_r ? i_drift : '0;
    o_job.first_block = i_block == '0;
    o_job.last_block = o_last_block;
    o_job.first_cell = i_bin == '0 && i_sub == '0;
    o_job.last_cell = o_last_bin;
  end

  // Register the drift operand to keep the state decode and the refine add out of the multiplier
  // stage. Its inputs settle at least one capture before the long lock takes the product.
  always_ff @(posedge i_clk) begin
    drift_frequency_r <= i_return_refine ? refine_freq
        : i_return_remeasure ? i_issue_frequency : freq_r;
  end

  // Frequency uncertainty of a strong PRN, half the phase 2 offset or half the cell spacing
  always_ff @(posedge i_clk) begin
    uncertainty_r <= refine_enable_r ? refine_step_r >> 1 : sub_step_r >> 1;
  end

  // Capture request
  assign o_snap_ms = long_r ? 4'd10 : 4'((last_block_r + NONCOH_W'(1)) * NONCOH_W'(coherent_ms(
      coherent_r
  )));

  assign o_coherent = coherent_r;
  assign o_long = long_r;
  assign o_per_capture = per_capture_r;
  assign o_prn_mask = prn_mask_r;
  assign o_ratio = ratio_r;
  assign o_refine_enable = refine_enable_r;
  assign o_xcorr_enable = xcorr_enable_r;
  assign o_guard = guard_r;
  assign o_margin = margin_r;
  assign o_drift_frequency = drift_frequency_r;
  assign o_uncertainty = uncertainty_r;

`ifndef SYNTHESIS
  // Every search has at least one sub-bin and one block per capture
  a_plan_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup |-> sub_count_r != '0 && per_capture_r != '0);
`endif

endmodule
