// Cell decisions, candidates and the cross-correlation check

module mrl_acq_judge
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_abort,
    input  logic          [    RATIO_W-1:0] i_ratio,
    input  logic                            i_xcorr_enable,
    input  logic          [    GUARD_W-1:0] i_guard_steps,
    input  logic          [   MARGIN_W-1:0] i_margin,
    input  logic          [     FREQ_W-1:0] i_uncertainty,
    input  logic                            i_in_xcorr,
    input  logic                            i_pipeline_idle,
    // issued cells
    input  sample_index_t                   i_cell_start,
    input  logic                            i_cell_issued,
    output logic          [  PRN_COUNT-1:0] o_detected,
    output logic          [        PRN_W:0] o_detected_count,
    output logic                            o_drained,
    // check jobs
    output logic                            o_xcorr_done,
    output logic                            o_xcorr_busy,
    output logic                            o_xcorr_job_valid,
    output acq_tag_t                        o_xcorr_job,
    input  logic                            i_job_ready,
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
    // result table
    output logic                            o_clear,
    output logic                            o_write,
    output logic          [      PRN_W-1:0] o_write_prn,
    output acq_result_t                     o_write_entry,
    output logic          [      PRN_W-1:0] o_peek_prn,
    input  logic                            i_peek_fresh,
    // Only the fields of the kept result are read from the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_result_t                     i_peek
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                        in_xcorr_r;
  logic                        xcorr_start;
  logic        [PRN_COUNT-1:0] refined_r;
  logic                        xcorr_write;
  logic        [    PRN_W-1:0] xcorr_write_prn;
  acq_result_t                 xcorr_write_entry;
  logic        [    PRN_W-1:0] xcorr_peek_prn;
  logic                        decide_write;
  logic        [    PRN_W-1:0] decide_write_prn;
  acq_result_t                 decide_write_entry;
  logic        [    PRN_W-1:0] decide_peek_prn;

  // Cell decisions
  logic        [    PRN_W-1:0] floor_prn;
  logic        [  POWER_W-1:0] entry_floor;

  mrl_acq_decide u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_ratio         (i_ratio),
      .i_xcorr_enable  (i_xcorr_enable),
      .i_cell_start    (i_cell_start),
      .i_cell_issued   (i_cell_issued),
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
      .o_detected      (o_detected),
      .o_detected_count(o_detected_count),
      .o_refined       (refined_r),
      .o_drained       (o_drained),
      .o_clear         (o_clear),
      .o_write         (decide_write),
      .o_write_prn     (decide_write_prn),
      .o_write_entry   (decide_write_entry),
      .o_peek_prn      (decide_peek_prn),
      .i_peek_fresh    (i_peek_fresh),
      .i_peek          (i_peek)
  );

  // The check owns the table ports while the sequencer waits for it
  assign o_peek_prn = i_in_xcorr ? xcorr_peek_prn : decide_peek_prn;
  assign o_write = i_in_xcorr ? xcorr_write : decide_write;
  assign o_write_prn = i_in_xcorr ? xcorr_write_prn : decide_write_prn;
  assign o_write_entry = i_in_xcorr ? xcorr_write_entry : decide_write_entry;

  // Start the check in the first cycle of the sequencer's check state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_xcorr_r <= 1'b0;
    end else begin
      in_xcorr_r <= i_in_xcorr;
    end
  end

  assign xcorr_start = i_in_xcorr && !in_xcorr_r;

  // Phase 1 candidates of every PRN
  logic                        cand_read;
  logic [CANDIDATE_ADDR_W-1:0] cand_address;
  logic [                63:0] cand_data;

  mrl_acq_cand u_cand (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ratio(i_ratio),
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

  mrl_acq_xcorr u_xcorr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (xcorr_start),
      .i_abort        (i_abort),
      .i_guard_steps  (i_guard_steps),
      .i_margin       (i_margin),
      .i_uncertainty  (i_uncertainty),
      .i_refined      (refined_r),
      .i_pipeline_idle(i_pipeline_idle),
      .o_done         (o_xcorr_done),
      .o_busy         (o_xcorr_busy),
      .o_job_valid    (o_xcorr_job_valid),
      .o_job          (o_xcorr_job),
      .i_job_ready    (i_job_ready),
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
      .i_peek         (i_peek),
      .o_write        (xcorr_write),
      .o_write_prn    (xcorr_write_prn),
      .o_write_entry  (xcorr_write_entry)
  );

`ifndef SYNTHESIS
  // Every cell decision is written before the check takes the table ports
  a_one_table_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_xcorr |-> !decide_write);
`endif

endmodule
