// Code replica, eight samples a group

module mrl_acq_replica_gen
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_load,
    input  logic [  G2_SEED_W-1:0] i_seed,
    input  logic [ACQ_INDEX_W-1:0] i_seek,
    input  logic                   i_step,
    output logic                   o_ready,
    output logic [           63:0] o_word
);

  // Replica amplitude of one keeps the scale cell clear of product saturation
  localparam logic [3:0] PLUS = 4'sd1;
  localparam logic [3:0] MINUS = -4'sd1;
  localparam logic [14:0] SAMPLE_STEP = 15'd2046;
  localparam logic [14:0] START_POSITION = 15'd1023;
  localparam int SEEK_CHIPS = 8;
  localparam int SEEK_W = 10;

  logic [          9:0] g1_r;
  logic [          9:0] g2_r;
  logic [         11:0] position_r;
  logic [         14:0] group_end;
  logic [          9:0] g1_step        [SEEK_CHIPS+1];
  logic [          9:0] g2_step        [SEEK_CHIPS+1];
  logic [ACQ_INDEX_W:0] start_sample;
  logic [         21:0] start_position;
  logic [   SEEK_W-1:0] seek_r;
  logic [          3:0] seek_step;

  // Sample 0 of the block holds replica sample -i_seek, so the code starts i_seek samples late
  assign start_sample   = {ACQ_INDEX_W'(0) - i_seek, 1'b1};
  assign start_position = (22'(start_sample) << 10) - 22'(start_sample);

  // Chips ahead of the group's first chip are the upper register bits
  always_comb begin
    for (int lane = 0; lane < SNAP_WORD_SAMPLES; lane++) begin
      logic [14:0] lane_position;
      logic [ 2:0] ahead;
      logic        chip;
      lane_position = 15'(position_r) + 15'(lane) * SAMPLE_STEP;
      ahead = 3'(lane_position >> 12);
      chip = g1_r[4'd9-4'(ahead)] ^ g2_r[4'd9-4'(ahead)];
      o_word[8*lane+:8] = {chip ? MINUS : PLUS, 4'd0};
    end
  end

  // Advance three or four chips per group
  assign group_end = 15'(position_r) + 15'(SNAP_WORD_SAMPLES) * SAMPLE_STEP;

  always_comb begin
    g1_step[0] = g1_r;
    g2_step[0] = g2_r;
    for (int chip = 1; chip <= SEEK_CHIPS; chip++) begin
      g1_step[chip] = g1_next(g1_step[chip-1]);
      g2_step[chip] = g2_next(g2_step[chip-1]);
    end
  end

  // Seek up to 1,022 chips, eight a cycle, before the first group
  assign seek_step = seek_r > SEEK_W'(SEEK_CHIPS) ? 4'(SEEK_CHIPS) : 4'(seek_r);
  assign o_ready   = seek_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_r <= '1;
      g2_r <= '0;
      position_r <= 12'(START_POSITION);
      seek_r <= '0;
    end else if (i_load) begin
      g1_r <= '1;
      g2_r <= i_seed;
      position_r <= start_position[11:0];
      seek_r <= start_position[21:12];
    end else if (seek_r != '0) begin
      g1_r   <= g1_step[seek_step];
      g2_r   <= g2_step[seek_step];
      seek_r <= seek_r - SEEK_W'(seek_step);
    end else if (i_step) begin
      g1_r <= g1_step[4'(group_end>>12)];
      g2_r <= g2_step[4'(group_end>>12)];
      position_r <= group_end[11:0];
    end
  end

`ifndef SYNTHESIS
  a_group_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> (group_end >> 12) == 15'd3 || (group_end >> 12) == 15'd4);

  a_step_after_seek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_ready);
`endif

endmodule
