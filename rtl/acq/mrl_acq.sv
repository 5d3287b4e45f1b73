// FFT acquisition engine

module mrl_acq
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  mrl_acq_pkg::acq_cfg_t                i_cfg,
    input  logic                                 i_start,
    input  logic                                 i_abort,
    output logic                                 o_busy,
    output logic                                 o_done,
    output mrl_acq_pkg::acq_status_t             o_status,
    input  logic                                 i_bb_valid,
    input  sample_index_t                        i_bb_index,
    // snapshot in mrl_fe
    output logic                                 o_snap_capture,
    output sample_index_t                        o_snap_start_index,
    output logic                     [      3:0] o_snap_ms,
    output logic                                 o_snap_cancel,
    input  logic                                 i_snap_refused,
    input  logic                                 i_snap_busy,
    input  logic                                 i_snap_done,
    output logic                                 o_snap_read_lock,
    input  logic                                 i_snap_read_granted,
    output logic                                 o_snap_rd_en,
    output logic                     [     11:0] o_snap_rd_addr,
    input  logic                     [     63:0] i_snap_rd_data,
    // result table
    input  logic                     [PRN_W-1:0] i_result_prn,
    output mrl_acq_pkg::acq_result_t             o_result,
    input  logic                     [PRN_W-1:0] i_ffe_result_prn,
    output mrl_acq_pkg::acq_result_t             o_ffe_result,
    output logic                                 o_ffe_result_fresh
);

  coherent_e                     coherent;
  logic                          job_valid;
  acq_tag_t                      job;
  logic                          job_ready;
  logic                          pipeline_idle;

  // Forward engine
  logic                          feed_valid;
  logic                          feed_first;
  logic signed [     DATA_W-1:0] feed_re;
  logic signed [     DATA_W-1:0] feed_im;
  acq_tag_t                      feed_tag;
  logic                          feed_in_transform;
  logic                          feed_idle;
  logic                          forward_flush;
  logic                          forward_valid;
  logic                          forward_first;
  logic        [ACQ_INDEX_W-1:0] forward_index;
  logic signed [     DATA_W-1:0] forward_re;
  logic signed [     DATA_W-1:0] forward_im;
  acq_tag_t                      forward_tag;
  logic                          forward_tags_empty;
  logic        [           15:0] forward_points_r;

  // Products and reorder buffer
  logic                          product_valid;
  logic                          product_first;
  logic                          product_last;
  logic        [ACQ_INDEX_W-1:0] product_index;
  logic signed [     DATA_W-1:0] product_re;
  logic signed [     DATA_W-1:0] product_im;
  acq_tag_t                      product_tag;
  logic                          saturated;
  logic                          reorder_valid;
  logic                          reorder_first;
  logic        [    SHIFT_W-1:0] reorder_shift;
  logic signed [     DATA_W-1:0] reorder_re;
  logic signed [     DATA_W-1:0] reorder_im;
  acq_tag_t                      reorder_tag;
  logic                          reorder_empty;

  // Inverse engine
  logic                          inverse_flush;
  logic                          inverse_valid;
  logic                          inverse_first;
  logic        [ACQ_INDEX_W-1:0] inverse_index;
  logic signed [     DATA_W-1:0] inverse_re;
  logic signed [     DATA_W-1:0] inverse_im;
  acq_tag_t                      inverse_tag;
  logic                          inverse_tags_empty;
  logic        [           15:0] inverse_points_r;

  // Cells and results
  logic                          cell_valid;
  acq_tag_t                      cell_tag;
  logic        [ACQ_INDEX_W-1:0] peak_index;
  logic        [    POWER_W-1:0] peak;
  logic        [    POWER_W-1:0] second;
  logic        [    POWER_W-1:0] peak_before;
  logic        [    POWER_W-1:0] peak_after;
  logic        [ EXPONENT_W-1:0] exponent;
  logic        [    POWER_W-1:0] floor_level;
  logic        [    POWER_W-1:0] probe_level;
  logic                          table_clear;
  logic                          table_write;
  logic        [      PRN_W-1:0] table_write_prn;
  acq_result_t                   table_write_entry;
  logic        [      PRN_W-1:0] issue_peek_prn;
  logic signed [     FREQ_W-1:0] issue_frequency;
  logic                          issue_ready;
  logic                          peek_ready;
  logic                          peek_fresh;
  logic        [      PRN_W-1:0] decide_peek_prn;
  acq_result_t                   decide_peek;

  mrl_acq_ctrl u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .o_busy             (o_busy),
      .o_done             (o_done),
      .o_status           (o_status),
      .i_bb_valid         (i_bb_valid),
      .i_bb_index         (i_bb_index),
      .o_snap_capture     (o_snap_capture),
      .o_snap_start_index (o_snap_start_index),
      .o_snap_ms          (o_snap_ms),
      .o_snap_cancel      (o_snap_cancel),
      .i_snap_refused     (i_snap_refused),
      .i_snap_busy        (i_snap_busy),
      .i_snap_done        (i_snap_done),
      .o_snap_read_lock   (o_snap_read_lock),
      .i_snap_read_granted(i_snap_read_granted),
      .o_coherent         (coherent),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .i_job_ready        (job_ready),
      .i_pipeline_idle    (pipeline_idle),
      .i_cell_valid       (cell_valid),
      .i_cell_tag         (cell_tag),
      .i_peak_index       (peak_index),
      .i_peak             (peak),
      .i_second           (second),
      .i_before           (peak_before),
      .i_after            (peak_after),
      .i_exponent         (exponent),
      .i_floor            (floor_level),
      .i_probe            (probe_level),
      .i_saturated        (saturated),
      .o_clear            (table_clear),
      .o_write            (table_write),
      .o_write_prn        (table_write_prn),
      .o_write_entry      (table_write_entry),
      .o_issue_peek_prn   (issue_peek_prn),
      .i_issue_frequency  (issue_frequency),
      .i_issue_ready      (issue_ready),
      .o_decide_peek_prn  (decide_peek_prn),
      .i_peek_ready       (peek_ready),
      .i_peek_fresh       (peek_fresh),
      .i_decide_peek      (decide_peek)
  );

  mrl_acq_feed u_feed (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_coherent    (coherent),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_job_ready   (job_ready),
      .o_snap_rd_en  (o_snap_rd_en),
      .o_snap_rd_addr(o_snap_rd_addr),
      .i_snap_rd_data(i_snap_rd_data),
      .o_valid       (feed_valid),
      .o_first       (feed_first),
      .o_re          (feed_re),
      .o_im          (feed_im),
      .o_tag         (feed_tag),
      .o_in_transform(feed_in_transform),
      .o_idle        (feed_idle)
  );

  // Drain an engine only between transforms
  assign forward_flush = !feed_valid && !feed_in_transform && forward_points_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_points_r <= '0;
    end else begin
      forward_points_r <= forward_points_r + 16'(feed_valid) - 16'(forward_valid);
    end
  end

  mrl_fft #(
      .LOG2_POINTS(ACQ_LOG2_POINTS),
      .DATA_W     (DATA_W)
  ) u_forward (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (feed_valid),
      .i_first  (feed_first),
      .i_inverse(1'b0),
      .i_shift  (4'd0),
      .i_re     (feed_re),
      .i_im     (feed_im),
      .i_flush  (forward_flush),
      .o_valid  (forward_valid),
      .o_first  (forward_first),
      .o_index  (forward_index),
      .o_re     (forward_re),
      .o_im     (forward_im)
  );

  mrl_acq_tag_fifo u_forward_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (feed_valid && feed_first),
      .i_tag  (feed_tag),
      .i_pop  (forward_valid && forward_first),
      .o_tag  (forward_tag),
      .o_empty(forward_tags_empty)
  );

  mrl_acq_spectrum u_spectrum (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (forward_valid),
      .i_first    (forward_first),
      .i_index    (forward_index),
      .i_re       (forward_re),
      .i_im       (forward_im),
      .i_tag      (forward_tag),
      .o_valid    (product_valid),
      .o_first    (product_first),
      .o_last     (product_last),
      .o_index    (product_index),
      .o_re       (product_re),
      .o_im       (product_im),
      .o_tag      (product_tag),
      .o_saturated(saturated)
  );

  mrl_acq_reorder u_reorder (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(product_valid),
      .i_first(product_first),
      .i_last (product_last),
      .i_index(product_index),
      .i_re   (product_re),
      .i_im   (product_im),
      .i_tag  (product_tag),
      .o_valid(reorder_valid),
      .o_first(reorder_first),
      .o_shift(reorder_shift),
      .o_re   (reorder_re),
      .o_im   (reorder_im),
      .o_tag  (reorder_tag),
      .o_empty(reorder_empty)
  );

  assign inverse_flush = !reorder_valid && inverse_points_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inverse_points_r <= '0;
    end else begin
      inverse_points_r <= inverse_points_r + 16'(reorder_valid) - 16'(inverse_valid);
    end
  end

  mrl_fft #(
      .LOG2_POINTS(ACQ_LOG2_POINTS),
      .DATA_W     (DATA_W)
  ) u_inverse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (reorder_valid),
      .i_first  (reorder_first),
      .i_inverse(1'b1),
      .i_shift  (reorder_shift),
      .i_re     (reorder_re),
      .i_im     (reorder_im),
      .i_flush  (inverse_flush),
      .o_valid  (inverse_valid),
      .o_first  (inverse_first),
      .o_index  (inverse_index),
      .o_re     (inverse_re),
      .o_im     (inverse_im)
  );

  mrl_acq_tag_fifo u_inverse_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (reorder_valid && reorder_first),
      .i_tag  (reorder_tag),
      .i_pop  (inverse_valid && inverse_first),
      .o_tag  (inverse_tag),
      .o_empty(inverse_tags_empty)
  );

  mrl_acq_power u_power (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (inverse_valid),
      .i_first     (inverse_first),
      .i_index     (inverse_index),
      .i_re        (inverse_re),
      .i_im        (inverse_im),
      .i_tag       (inverse_tag),
      .o_cell_valid(cell_valid),
      .o_cell_tag  (cell_tag),
      .o_peak_index(peak_index),
      .o_peak      (peak),
      .o_second    (second),
      .o_before    (peak_before),
      .o_after     (peak_after),
      .o_exponent  (exponent),
      .o_floor     (floor_level),
      .o_probe     (probe_level)
  );

  assign pipeline_idle = feed_idle && forward_points_r == '0 && !product_valid && reorder_empty
      && inverse_points_r == '0 && forward_tags_empty && inverse_tags_empty;

  mrl_acq_results u_results (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (table_clear),
      .i_write          (table_write),
      .i_write_prn      (table_write_prn),
      .i_write_entry    (table_write_entry),
      .i_issue_prn      (issue_peek_prn),
      .o_issue_frequency(issue_frequency),
      .o_issue_ready    (issue_ready),
      .i_peek_prn       (decide_peek_prn),
      .o_peek_ready     (peek_ready),
      .o_peek           (decide_peek),
      .o_peek_fresh     (peek_fresh),
      .i_read_prn       (i_result_prn),
      .o_read           (o_result),
      .i_ffe_read_prn   (i_ffe_result_prn),
      .o_ffe_read       (o_ffe_result),
      .o_ffe_fresh      (o_ffe_result_fresh)
  );

`ifndef SYNTHESIS
  // Reads only while the snapshot is granted
  a_snap_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snap_rd_en |-> o_snap_read_lock && i_snap_read_granted);

  a_no_capture_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_capture |-> !o_snap_read_lock);

  a_code_before_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid && product_first |-> !product_tag.code);
`endif

endmodule
