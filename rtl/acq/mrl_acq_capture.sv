// Acquisition capture scheduling

module mrl_acq_capture
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_abort,
    input  logic                            i_long,
    input  logic          [            3:0] i_per_capture,
    input  logic                            i_bb_valid,
    input  sample_index_t                   i_bb_index,
    input  logic                            i_snap_busy,
    input  logic                            i_snap_refused,
    input  logic                            i_snap_read_granted,
    // sequencer state
    input  logic                            i_in_capture,
    input  logic                            i_in_long_capture,
    input  logic                            i_in_long_wait,
    input  logic                            i_in_long_lock,
    input  logic                            i_block_issued,
    input  logic                            i_last_block,
    input  logic signed   [     FREQ_W-1:0] i_drift_frequency,
    // schedule
    output sample_index_t                   o_snap_start_index,
    output sample_index_t                   o_cell_start,
    output logic                            o_capture_ready,
    output logic                            o_capture_end,
    output logic          [            3:0] o_capture_blocks,
    output logic          [ACQ_INDEX_W-1:0] o_drift
);

  // Lead of the capture start over the current sample
  localparam int SNAP_LEAD = 16;

  // Long integration: captures 11 ms apart
  localparam int CAPTURE_SPACING_MS = 11;
  localparam sample_index_t CAPTURE_SPACING = sample_index_t'(CAPTURE_SPACING_MS * SAMPLES_PER_MS);

  // Code drift in 2.048 Msps samples is F * ms * 170 / 2^35, within 0.2 % of the carrier-aided
  // code Doppler (carrier Doppler over 1540).
  localparam int DRIFT_PER_CAPTURE = CAPTURE_SPACING_MS * 170;
  localparam int DRIFT_SHIFT = 35;

  logic                         capture_ready_r;
  logic          [NONCOH_W-1:0] capture_r;
  logic          [         3:0] capture_blocks_r;
  sample_index_t                cell_start_r;
  sample_index_t                capture_start_r;
  sample_index_t                start_index_r;
  logic          [        17:0] elapsed_r;
  logic signed   [        49:0] drift_product;
  logic                         take_first;
  logic                         take_long;

  assign take_first = i_in_capture && i_bb_valid && !i_snap_busy;
  assign take_long = i_in_long_capture && i_bb_valid && !i_snap_busy;
  assign o_capture_end = i_long && (i_last_block || capture_blocks_r == i_per_capture - 4'd1);

  // Capture request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_start_index <= '0;
    end else if (take_first) begin
      o_snap_start_index <= i_bb_index + sample_index_t'(SNAP_LEAD);
      start_index_r <= i_bb_index + sample_index_t'(SNAP_LEAD);
    end else if (take_long) begin
      o_snap_start_index <= capture_r == '0 ? i_bb_index + sample_index_t'(SNAP_LEAD)
          : capture_start_r + CAPTURE_SPACING;
    end
  end

  // Long integration: capture, block and drift bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_start)) begin
      capture_ready_r <= 1'b0;
      capture_r <= '0;
      capture_blocks_r <= '0;
      elapsed_r <= '0;
    end else if (i_in_long_wait && i_snap_refused) begin
      capture_r <= '0;
      elapsed_r <= '0;
    end else if (i_in_long_lock && i_snap_read_granted && !i_abort) begin
      capture_ready_r  <= 1'b1;
      capture_blocks_r <= '0;
    end else if (i_block_issued && i_long) begin
      capture_blocks_r <= capture_blocks_r + 4'd1;
      if (o_capture_end) begin
        capture_ready_r <= 1'b0;
        capture_blocks_r <= '0;
        capture_r <= i_last_block ? '0 : capture_r + NONCOH_W'(1);
        elapsed_r <= i_last_block ? '0 : elapsed_r + 18'(DRIFT_PER_CAPTURE);
      end
    end else if (i_abort) begin
      capture_ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_long && !i_abort) begin
      if (capture_r == '0) begin
        capture_start_r <= i_bb_index + sample_index_t'(SNAP_LEAD);
        cell_start_r <= i_bb_index + sample_index_t'(SNAP_LEAD);
      end else begin
        capture_start_r <= capture_start_r + CAPTURE_SPACING;
      end
    end
  end

  mrl_acq_mul #(
      .A_W(FREQ_W),
      .B_W(18)
  ) u_drift (
      .i_clk    (i_clk),
      .i_a      (i_drift_frequency),
      .i_b      (elapsed_r),
      .o_product(drift_product)
  );

  always_ff @(posedge i_clk) begin
    if (i_in_long_lock) begin
      o_drift <= ACQ_INDEX_W'((drift_product + (50'sd1 <<< (DRIFT_SHIFT - 1))) >>> DRIFT_SHIFT);
    end
  end

  assign o_cell_start = i_long ? cell_start_r : start_index_r;
  assign o_capture_ready = capture_ready_r;
  assign o_capture_blocks = capture_blocks_r;

endmodule
