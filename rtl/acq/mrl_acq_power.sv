// Power, non-coherent accumulation and peaks

module mrl_acq_power
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
#(
    parameter int LOG2_POINTS = ACQ_LOG2_POINTS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // inverse engine output
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic        [LOG2_POINTS-1:0] i_index,
    input  logic signed [     DATA_W-1:0] i_re,
    input  logic signed [     DATA_W-1:0] i_im,
    input  acq_tag_t                      i_tag,
    // one result per finished cell
    output logic                          o_cell_valid,
    output acq_tag_t                      o_cell_tag,
    output logic        [LOG2_POINTS-1:0] o_peak_index,
    output logic        [    POWER_W-1:0] o_peak,
    output logic        [    POWER_W-1:0] o_second,
    output logic        [    POWER_W-1:0] o_before,
    output logic        [    POWER_W-1:0] o_after,
    output logic        [ EXPONENT_W-1:0] o_exponent,
    output logic        [    POWER_W-1:0] o_floor,
    output logic        [    POWER_W-1:0] o_probe
);

  localparam int POINTS = 2 ** LOG2_POINTS;
  localparam int BANK_W = LOG2_POINTS - 1;
  localparam int SQUARE_W = 2 * DATA_W;
  localparam int PIPE = 5;
  localparam int FLOOR_SUM_W = POWER_W + LOG2_POINTS;

  acq_tag_t                      tag_r;
  acq_tag_t                      tag;
  logic        [LOG2_POINTS-1:0] position_r;
  logic        [LOG2_POINTS-1:0] position;
  logic        [ EXPONENT_W-1:0] cell_exponent_r;
  logic        [ EXPONENT_W-1:0] block_exponent;
  logic        [ EXPONENT_W-1:0] merged_exponent;
  logic        [ EXPONENT_W-1:0] old_shift_r;
  logic        [ EXPONENT_W-1:0] new_shift_r;
  logic        [ EXPONENT_W-1:0] old_shift;
  logic        [ EXPONENT_W-1:0] new_shift;

  // Per-point pipeline
  logic        [       PIPE-1:0] stage_valid_r;
  logic        [       PIPE-1:0] stage_first_r;
  logic        [       PIPE-1:0] stage_last_r;
  logic        [            2:0] stage_add_r;
  logic        [       PIPE-1:0] stage_peak_r;
  logic        [LOG2_POINTS-1:0] stage_index_r      [PIPE];
  logic        [ EXPONENT_W-1:0] stage_old_shift_r  [PIPE];
  logic        [ EXPONENT_W-1:0] stage_new_shift_r  [PIPE];
  logic signed [   SQUARE_W-1:0] square_re;
  logic signed [   SQUARE_W-1:0] square_im;
  logic        [    POWER_W-1:0] old_value;
  logic        [    POWER_W-1:0] old_r;
  logic        [    POWER_W-1:0] old_aligned_r;
  logic        [    POWER_W-1:0] power_r;
  logic        [    POWER_W-1:0] sum_r;
  logic        [    POWER_W-1:0] hold_value_r;
  logic        [LOG2_POINTS-1:0] hold_index_r;
  logic                          hold_r;
  logic        [    POWER_W-1:0] write_value_r;
  logic        [LOG2_POINTS-1:0] write_index_r;
  logic                          write_r;

  // Accumulator banks, split on index bit 1 so both neighbours of a peak read at once
  logic        [            1:0] bank_re;
  logic        [            1:0] bank_we;
  logic        [     BANK_W-1:0] bank_raddr         [   2];
  logic        [     BANK_W-1:0] bank_waddr;
  logic        [    POWER_W-1:0] bank_rdata         [   2];
  logic                          read_bank_r;
  logic                          rmw_read;
  logic        [LOG2_POINTS-1:0] address;

  // Peak list
  logic                          peak_done;
  logic        [LOG2_POINTS-1:0] peak_index;
  logic        [    POWER_W-1:0] peak_value;
  logic        [LOG2_POINTS-1:0] second_index;
  logic        [    POWER_W-1:0] second_value;
  logic        [LOG2_POINTS-1:0] before_index;
  logic        [LOG2_POINTS-1:0] after_index;
  logic                          neighbour_r;
  logic                          before_bank_r;
  acq_tag_t                      peak_tag_r;
  acq_tag_t                      done_tag_r;
  logic        [ EXPONENT_W-1:0] peak_exponent_r;
  acq_tag_t                      tag_line_r         [   5];
  logic        [ EXPONENT_W-1:0] exponent_line_r    [   5];
  acq_tag_t                      tag_at_stage4;
  logic        [ EXPONENT_W-1:0] exponent_at_stage4;

  // Floor and probe level of the last block
  logic        [FLOOR_SUM_W-1:0] floor_sum;
  logic        [FLOOR_SUM_W-1:0] floor_sum_r;
  logic        [    POWER_W-1:0] probe_level;
  logic        [    POWER_W-1:0] probe_level_r;
  logic        [    POWER_W-1:0] floor_done_r;
  logic        [    POWER_W-1:0] probe_done_r;
  logic        [LOG2_POINTS-1:0] probe_distance;
  logic                          probe_hit;

  // Track the block and its tag
  assign tag = i_first ? i_tag : tag_r;
  assign position = i_first ? '0 : position_r + LOG2_POINTS'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '1;
    end else if (i_valid) begin
      position_r <= position;
    end
  end

  // Align the block to the cell exponent
  assign block_exponent = EXPONENT_W'(i_tag.shift) << 1;
  assign merged_exponent = i_tag.first_block || block_exponent > cell_exponent_r ?
      block_exponent : cell_exponent_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      tag_r <= i_tag;
      cell_exponent_r <= merged_exponent;
      old_shift_r <= merged_exponent - cell_exponent_r;
      new_shift_r <= merged_exponent - block_exponent;
    end
  end

  assign old_shift = i_first ? merged_exponent - cell_exponent_r : old_shift_r;
  assign new_shift = i_first ? merged_exponent - block_exponent : new_shift_r;

  // Move the lag by the code drift of the capture, so every capture adds at the same code phase
  assign address   = i_index + LOG2_POINTS'(tag.offset);

  // Read the running sum beside the squares
  assign rmw_read  = i_valid && !tag.first_block;

  mrl_acq_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_square_re (
      .i_clk    (i_clk),
      .i_a      (i_re),
      .i_b      (i_re),
      .o_product(square_re)
  );

  mrl_acq_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_square_im (
      .i_clk    (i_clk),
      .i_a      (i_im),
      .i_b      (i_im),
      .o_product(square_im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[PIPE-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_first_r <= {stage_first_r[PIPE-2:0], i_first};
    stage_last_r <= {stage_last_r[PIPE-2:0], position == LOG2_POINTS'(POINTS - 1)};
    stage_add_r <= {stage_add_r[1:0], !tag.first_block};
    stage_peak_r <= {stage_peak_r[PIPE-2:0], tag.last_block};
    stage_index_r[0] <= address;
    stage_old_shift_r[0] <= old_shift;
    stage_new_shift_r[0] <= new_shift;
    for (int stage = 1; stage < PIPE; stage++) begin
      stage_index_r[stage] <= stage_index_r[stage-1];
      stage_old_shift_r[stage] <= stage_old_shift_r[stage-1];
      stage_new_shift_r[stage] <= stage_new_shift_r[stage-1];
    end
  end

  // Hold the old sum
  assign old_value = bank_rdata[read_bank_r];

  always_ff @(posedge i_clk) begin
    old_r <= old_value;
  end

  // Form the power and shift the old sum
  always_ff @(posedge i_clk) begin
    power_r <= POWER_W'((SQUARE_W + 1)'(square_re) + (SQUARE_W + 1)'(square_im)) >> POWER_SHIFT;
    old_aligned_r <= old_r >> stage_old_shift_r[1];
  end

  // Add the aligned block
  always_ff @(posedge i_clk) begin
    sum_r <= (stage_add_r[2] ? old_aligned_r : '0) + (power_r >> stage_new_shift_r[2]);
  end

  // Write back two cycles after the sum. A peak is known seven cycles after the last point of
  // its cell, and the late write keeps the next cell from overwriting its neighbours before then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r  <= 1'b0;
      write_r <= 1'b0;
    end else begin
      hold_r  <= stage_valid_r[3];
      write_r <= hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_value_r  <= sum_r;
    hold_index_r  <= stage_index_r[3];
    write_value_r <= hold_value_r;
    write_index_r <= hold_index_r;
  end

  assign before_index = peak_index - LOG2_POINTS'(1);
  assign after_index  = peak_index + LOG2_POINTS'(1);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_we[bank] = write_r && write_index_r[1] == 1'(bank);
    assign bank_re[bank] = (rmw_read && address[1] == 1'(bank)) || peak_done;
    assign bank_raddr[bank] = !peak_done ? {address[LOG2_POINTS-1:2], address[0]}
        : after_index[1] == 1'(bank) ? {after_index[LOG2_POINTS-1:2], after_index[0]}
        : {before_index[LOG2_POINTS-1:2], before_index[0]};

    mrl_ram_2p #(
        .DEPTH(POINTS / 2),
        .WIDTH(POWER_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr),
        .i_wdata(write_value_r),
        .i_re   (bank_re[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign bank_waddr = {write_index_r[LOG2_POINTS-1:2], write_index_r[0]};

  always_ff @(posedge i_clk) begin
    read_bank_r <= address[1];
  end

  // Search the peaks over the last block
  mrl_acq_peak #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (stage_valid_r[4] && stage_peak_r[4]),
      .i_first       (stage_first_r[4]),
      .i_last        (stage_last_r[4]),
      .i_index       (hold_index_r),
      .i_value       (hold_value_r),
      .o_done        (peak_done),
      .o_peak_index  (peak_index),
      .o_peak        (peak_value),
      .o_second_index(second_index),
      .o_second      (second_value)
  );

  // Keep the tag and exponent of the last block at its last point
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[4] && stage_last_r[4] && stage_peak_r[4]) begin
      peak_tag_r <= tag_at_stage4;
      peak_exponent_r <= exponent_at_stage4;
    end
  end


  always_ff @(posedge i_clk) begin
    tag_line_r[0] <= tag;
    exponent_line_r[0] <= i_first ? merged_exponent : cell_exponent_r;
    for (int stage = 1; stage < 5; stage++) begin
      tag_line_r[stage] <= tag_line_r[stage-1];
      exponent_line_r[stage] <= exponent_line_r[stage-1];
    end
  end

  assign tag_at_stage4 = tag_line_r[4];
  assign exponent_at_stage4 = exponent_line_r[4];

  // Sum the final values for the floor and keep the largest within one sample of the probe
  assign probe_distance = hold_index_r - tag_at_stage4.probe;
  assign probe_hit = probe_distance == '0 || probe_distance == LOG2_POINTS'(1)
      || probe_distance == '1;
  assign floor_sum = (stage_first_r[4] ? '0 : floor_sum_r) + FLOOR_SUM_W'(hold_value_r);
  assign probe_level = (stage_first_r[4] ? '0 : probe_level_r);

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[4] && stage_peak_r[4]) begin
      floor_sum_r   <= floor_sum;
      probe_level_r <= probe_hit && hold_value_r > probe_level ? hold_value_r : probe_level;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[4] && stage_last_r[4] && stage_peak_r[4]) begin
      floor_done_r <= POWER_W'(floor_sum >> LOG2_POINTS);
      probe_done_r <= probe_hit && hold_value_r > probe_level ? hold_value_r : probe_level;
    end
  end

  // Collect the neighbours one cycle after the peak
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      neighbour_r <= 1'b0;
    end else begin
      neighbour_r <= peak_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peak_done) begin
      before_bank_r <= before_index[1];
      done_tag_r <= peak_tag_r;
      o_peak_index <= peak_index;
      o_peak <= peak_value;
      o_second <= second_value;
      o_exponent <= peak_exponent_r;
      o_floor <= floor_done_r;
      o_probe <= probe_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cell_valid <= 1'b0;
    end else begin
      o_cell_valid <= neighbour_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (neighbour_r) begin
      o_before <= bank_rdata[before_bank_r];
      o_after <= bank_rdata[!before_bank_r];
      o_cell_tag <= done_tag_r;
    end
  end

`ifndef SYNTHESIS
  a_first_block_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(peak_done && rmw_read));

  a_second_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      peak_done |-> peak_value >= second_value
          && second_index - peak_index > LOG2_POINTS'(2)
          && second_index - peak_index < LOG2_POINTS'(POINTS - 2));
`endif

endmodule
