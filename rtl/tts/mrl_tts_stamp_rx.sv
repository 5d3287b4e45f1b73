// Receive mark crossing and merge

module mrl_tts_stamp_rx
  import mrl_tts_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_toggle,
    input  logic               i_flag,
    input  logic               i_blank,
    input  logic [PHASE_W-1:0] i_position,
    input  logic               i_fine,
    output logic               o_valid,
    output logic               o_late,
    output logic               o_fine,
    output logic [PHASE_W-1:0] o_position
);

  localparam int RISE_STAGES = 2;
  localparam int FALL_STAGES = 3;

  logic               rise_sync;
  logic               fall_sync;
  logic               flag_sync;
  logic               level_r;
  logic               wait_r;
  logic               fall_prev_r;
  logic [PHASE_W-1:0] held_position_r;
  logic               held_fine_r;
  logic               open;
  logic               fall_early;
  logic               fall_now;
  logic               close;
  logic               in_order;
  logic [PHASE_W-1:0] position;
  logic               fine;
  logic               central;
  logic               late;
  logic               valid_r;
  logic               late_r;
  logic               fine_r;
  logic [PHASE_W-1:0] position_r;

  // Sample the toggle on both edges and the flag on the rising edge
  mrl_sync #(
      .STAGES(RISE_STAGES),
      .RESET_VALUE(1'b0)
  ) u_rise_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_toggle),
      .o_sync (rise_sync)
  );

  mrl_sync_fall #(
      .STAGES(FALL_STAGES),
      .RESET_VALUE(1'b0)
  ) u_fall_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_toggle),
      .o_sync (fall_sync)
  );

  // Read the flag as raised during the core reset, so the refilling toggle is not taken for a mark
  mrl_sync #(
      .STAGES(RISE_STAGES),
      .RESET_VALUE(1'b1)
  ) u_flag_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_flag),
      .o_sync (flag_sync)
  );

  // Open on the rising-edge output, which changes no later than the falling-edge one
  assign open       = !wait_r && !i_blank && !flag_sync && rise_sync != level_r;
  assign fall_early = fall_prev_r != level_r;
  assign fall_now   = fall_sync != level_r;
  assign close      = wait_r || (open && (fall_early || fall_now));

  // Take the phase of the opening cycle, and date the mark coarsely when the falling-edge output
  // did not follow in the same cycle or the next
  assign position   = wait_r ? held_position_r : i_position;
  assign in_order   = wait_r ? fall_now : !fall_early;
  assign fine       = (wait_r ? held_fine_r : i_fine) && in_order;

  // Pick the cycle. With the edge in the middle half the rising-edge output dates it, else the
  // falling-edge output does, and the last quarter belongs to the cycle before.
  assign central    = position[PHASE_W-1] ^ position[PHASE_W-2];
  assign late       = fine && !central ? position[PHASE_W-1] : wait_r;

  // Follow the toggle while blanked, else track the open event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r         <= 1'b0;
      wait_r          <= 1'b0;
      fall_prev_r     <= 1'b0;
      held_position_r <= '0;
      held_fine_r     <= 1'b0;
    end else begin
      fall_prev_r <= fall_sync;
      if (close) begin
        level_r <= !level_r;
        wait_r  <= 1'b0;
      end else if (open) begin
        wait_r          <= 1'b1;
        held_position_r <= i_position;
        held_fine_r     <= i_fine;
      end else if (i_blank || flag_sync) begin
        level_r <= rise_sync;
      end
    end
  end

  // Register the decision, which keeps the crossing logic out of the multiplier's cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= close;
    end
  end

  always_ff @(posedge i_clk) begin
    late_r     <= late;
    fine_r     <= fine;
    position_r <= fine ? position : '0;
  end

  assign o_valid    = valid_r;
  assign o_late     = late_r;
  assign o_fine     = fine_r;
  assign o_position = position_r;

`ifndef SYNTHESIS
  // An event waits at most one cycle for the falling-edge output
  a_wait_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> close);

  // Each close turns the tracked level
  a_close_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |=> level_r != $past(level_r));

  // Nothing opens while blanked or flagged
  a_quiet_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_blank || flag_sync) && !wait_r |-> !close);
`endif

endmodule
