// Pulse input sampling on both clock edges

module mrl_tts_stamp_pulse (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_pps_in,
    input  logic i_blank,
    output logic o_valid,
    output logic o_rise
);

  localparam int RISE_STAGES = 2;
  localparam int FALL_STAGES = 3;

  logic rise_sync;
  logic fall_sync;
  logic rise_r;
  logic rise_prev_r;
  logic fall_prev_r;
  logic rise_old_r;
  logic fall_old_r;
  logic rise_first;
  logic fall_first;

  // Sample on both edges. Reset values of 1 keep a pulse that is high at reset from counting.
  mrl_sync #(
      .STAGES(RISE_STAGES),
      .RESET_VALUE(1'b1)
  ) u_rise_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pps_in),
      .o_sync (rise_sync)
  );

  mrl_sync_fall #(
      .STAGES(FALL_STAGES),
      .RESET_VALUE(1'b1)
  ) u_fall_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pps_in),
      .o_sync (fall_sync)
  );

  // Align the rising-edge sample of cycle n with the falling-edge sample of the same cycle, and
  // keep the two cycles before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_r      <= 1'b1;
      rise_prev_r <= 1'b1;
      fall_prev_r <= 1'b1;
      rise_old_r  <= 1'b1;
      fall_old_r  <= 1'b1;
    end else begin
      rise_r      <= rise_sync;
      rise_prev_r <= rise_r;
      fall_prev_r <= fall_sync;
      rise_old_r  <= rise_prev_r;
      fall_old_r  <= fall_prev_r;
    end
  end

  // Find the first high sample after four low ones
  assign rise_first = rise_r && !fall_prev_r && !rise_prev_r && !fall_old_r && !rise_old_r;
  assign fall_first = !rise_r && fall_sync && !fall_prev_r && !rise_prev_r && !fall_old_r;

  assign o_valid    = (rise_first || fall_first) && !i_blank;
  assign o_rise     = rise_first;

`ifndef SYNTHESIS
  // Four low samples lie between two pulses, so they are never in adjacent cycles
  a_pulse_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);
`endif

endmodule
