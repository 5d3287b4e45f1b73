// Acquisition cell decisions

module mrl_acq_decide
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic          [    RATIO_W-1:0] i_ratio,
    input  logic                            i_xcorr_enable,
    input  sample_index_t                   i_cell_start,
    input  logic                            i_cell_issued,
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
    // floor of the kept cell of each PRN
    input  logic          [      PRN_W-1:0] i_floor_prn,
    output logic          [    POWER_W-1:0] o_entry_floor,
    // progress
    output logic          [  PRN_COUNT-1:0] o_detected,
    output logic          [        PRN_W:0] o_detected_count,
    output logic          [  PRN_COUNT-1:0] o_refined,
    output logic                            o_drained,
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

  localparam int DRAIN_CYCLES = 32;

  typedef enum logic [2:0] {
    D_IDLE,
    D_COMPARE,
    D_UPDATE,
    D_RATIO,
    D_RATIO_WAIT,
    D_WRITE
  } decide_e;

  typedef struct packed {
    logic [ACQ_INDEX_W-1:0]   index;
    logic signed [FREQ_W-1:0] frequency;
    logic [BIN_W-1:0]         bin;
    logic [POWER_W-1:0]       peak;
    logic [POWER_W-1:0]       second;
    logic [POWER_W-1:0]       peak_before;
    logic [POWER_W-1:0]       peak_after;
    logic [EXPONENT_W-1:0]    exponent;
    logic [POWER_W-1:0]       floor_level;
    sample_index_t            start;
  } candidate_t;

  decide_e                           decide_r;
  // The cell fields travel in cell_r, so only the control bits of the tag are read
  /* verilator lint_off UNUSEDSIGNAL */
  acq_tag_t                          cell_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  candidate_t                        cell_r;
  candidate_t                        best_r;
  logic                              better_r;
  logic                              cell_pending_r;
  logic        [POWER_W+RATIO_W+1:0] threshold;
  logic        [                1:0] ratio_wait_r;
  logic                              detected;
  logic                              cell_retired;
  logic        [         CELL_W-1:0] outstanding_r;
  logic        [                5:0] drain_count_r;
  logic        [      PRN_COUNT-1:0] detected_r;
  logic        [            PRN_W:0] detected_count_r;
  logic        [      PRN_COUNT-1:0] refined_r;
  logic                              write_r;
  logic        [          PRN_W-1:0] write_prn_r;
  acq_result_t                       write_entry_r;
  logic        [        POWER_W-1:0] entry_floor_r    [PRN_COUNT];

  // Compare two powers on a common exponent
  function automatic logic stronger(logic [POWER_W-1:0] a, logic [EXPONENT_W-1:0] a_exponent,
                                    logic [POWER_W-1:0] b, logic [EXPONENT_W-1:0] b_exponent);
    logic [2*POWER_W-1:0] wide_a;
    logic [2*POWER_W-1:0] wide_b;
    wide_a = (2 * POWER_W)'(a);
    wide_b = (2 * POWER_W)'(b);
    if (a_exponent >= b_exponent) begin
      wide_a = wide_a << (a_exponent - b_exponent);
    end else begin
      wide_b = wide_b << (b_exponent - a_exponent);
    end
    return wide_a > wide_b;
  endfunction

  // Count cells from issue to decision
  assign cell_retired = decide_r == D_UPDATE && !(cell_tag_r.last_cell)
      || decide_r == D_WRITE && i_peek_fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + CELL_W'(i_cell_issued) - CELL_W'(cell_retired);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
    end else if (!i_pipeline_idle || outstanding_r != '0 || decide_r != D_IDLE) begin
      drain_count_r <= '0;
    end else if (!o_drained) begin
      drain_count_r <= drain_count_r + 6'd1;
    end
  end

  assign o_drained = drain_count_r == 6'(DRAIN_CYCLES);

  // Take each finished cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_pending_r <= 1'b0;
    end else if (i_cell_valid && !i_cell_tag.replica) begin
      cell_pending_r <= 1'b1;
    end else if (decide_r == D_IDLE) begin
      cell_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cell_valid && !i_cell_tag.replica) begin
      cell_tag_r <= i_cell_tag;
      cell_r.index <= i_peak_index;
      cell_r.frequency <= i_cell_tag.frequency;
      cell_r.bin <= i_cell_tag.bin;
      cell_r.peak <= i_peak;
      cell_r.second <= i_second;
      cell_r.peak_before <= i_before;
      cell_r.peak_after <= i_after;
      cell_r.exponent <= i_exponent;
      cell_r.floor_level <= i_floor;
      cell_r.start <= i_cell_start;
    end
  end


  // Threshold product, two stages
  mrl_acq_mul #(
      .A_W(POWER_W + 1),
      .B_W(RATIO_W + 1)
  ) u_threshold (
      .i_clk    (i_clk),
      .i_a      ({1'b0, best_r.second}),
      .i_b      ({1'b0, i_ratio}),
      .o_product(threshold)
  );

  assign detected = best_r.peak != '0
      && (POWER_W + RATIO_W + 2)'({best_r.peak, RATIO_FRAC_W'(0)}) >= threshold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= D_IDLE;
      detected_r <= '0;
      detected_count_r <= '0;
      write_r <= 1'b0;
      o_clear <= 1'b0;
    end else begin
      write_r <= 1'b0;
      o_clear <= i_start;
      if (i_start) begin
        detected_r <= '0;
        detected_count_r <= '0;
      end
      case (decide_r)
        D_IDLE: begin
          if (cell_pending_r) begin
            decide_r <= D_COMPARE;
          end
        end

        // The first cell of a PRN starts from its phase 1 result in phase 2
        D_COMPARE: begin
          if (i_peek_fresh) begin
            if (!cell_tag_r.refine && cell_tag_r.first_cell) begin
              better_r <= 1'b1;
            end else if (cell_tag_r.refine && cell_tag_r.first_cell) begin
              better_r <= stronger(cell_r.peak, cell_r.exponent, i_peek.peak, i_peek.exponent);
            end else begin
              better_r <= stronger(cell_r.peak, cell_r.exponent, best_r.peak, best_r.exponent);
            end
            if (cell_tag_r.refine && cell_tag_r.first_cell) begin
              best_r.index <= i_peek.code_phase;
              best_r.frequency <= i_peek.frequency;
              best_r.bin <= i_peek.bin;
              best_r.peak <= i_peek.peak;
              best_r.second <= i_peek.second_peak;
              best_r.peak_before <= i_peek.peak_before;
              best_r.peak_after <= i_peek.peak_after;
              best_r.exponent <= i_peek.exponent;
              best_r.floor_level <= entry_floor_r[cell_tag_r.prn];
              best_r.start <= i_peek.snap_start_index;
            end
            decide_r <= D_UPDATE;
          end
        end

        D_UPDATE: begin
          if (better_r) begin
            best_r <= cell_r;
            if (cell_tag_r.refine) begin
              best_r.bin <= best_r.bin;
            end
          end
          decide_r <= cell_tag_r.last_cell ? D_RATIO : D_IDLE;
          ratio_wait_r <= '0;
        end

        D_RATIO: begin
          ratio_wait_r <= ratio_wait_r + 2'd1;
          if (ratio_wait_r == 2'd2) begin
            decide_r <= D_WRITE;
          end
        end

        D_WRITE: begin
          if (i_peek_fresh) begin
            write_r <= 1'b1;
            if (!cell_tag_r.refine && !cell_tag_r.remeasure && detected) begin
              detected_r[cell_tag_r.prn] <= 1'b1;
              detected_count_r <= detected_count_r + (PRN_W + 1)'(1);
            end
            decide_r <= D_IDLE;
          end
        end

        default: decide_r <= D_IDLE;
      endcase
    end
  end

  // Entry for the table
  always_ff @(posedge i_clk) begin
    if (decide_r == D_WRITE && i_peek_fresh) begin
      write_prn_r <= cell_tag_r.prn;
      write_entry_r.valid <= 1'b1;
      write_entry_r.detected <= cell_tag_r.refine || cell_tag_r.remeasure ?
          i_peek.detected : detected;
      write_entry_r.refined <= cell_tag_r.remeasure ? i_peek.refined
          : cell_tag_r.refine && !i_xcorr_enable;
      write_entry_r.xcorr <= 1'b0;
      write_entry_r.code_phase <= best_r.index;
      write_entry_r.frequency <= best_r.frequency;
      write_entry_r.bin <= cell_tag_r.remeasure ? i_peek.bin : best_r.bin;
      write_entry_r.peak <= best_r.peak;
      write_entry_r.second_peak <= best_r.second;
      write_entry_r.peak_before <= best_r.peak_before;
      write_entry_r.peak_after <= best_r.peak_after;
      write_entry_r.exponent <= best_r.exponent;
      write_entry_r.snap_start_index <= best_r.start;
    end
  end


  // Keep the floor of every written entry for the cross-correlation check
  always_ff @(posedge i_clk) begin
    if (decide_r == D_WRITE && i_peek_fresh) begin
      entry_floor_r[cell_tag_r.prn] <= best_r.floor_level;
    end
  end

  assign o_entry_floor = entry_floor_r[i_floor_prn];

  // PRNs whose phase 2 finished, marked refined after the check
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      refined_r <= '0;
    end else if (decide_r == D_WRITE && i_peek_fresh && cell_tag_r.refine) begin
      refined_r[cell_tag_r.prn] <= 1'b1;
    end
  end

  assign o_peek_prn = cell_tag_r.prn;
  assign o_write = write_r;
  assign o_write_prn = write_prn_r;
  assign o_write_entry = write_entry_r;
  assign o_detected = detected_r;
  assign o_detected_count = detected_count_r;
  assign o_refined = refined_r;

`ifndef SYNTHESIS
  a_one_cell_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> !cell_pending_r);

  a_cell_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_r == D_IDLE && cell_pending_r |=> !cell_pending_r && decide_r == D_COMPARE);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cell_retired |-> outstanding_r != '0);
`endif

endmodule
