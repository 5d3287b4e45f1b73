// Receive mark toggle, reference domain

module mrl_tts_stamp_ref (
    input  logic i_clk_ref,
    input  logic i_ref_rst_n,
    input  logic i_rx_mark,
    output logic o_toggle,
    output logic o_flag
);

  localparam int RELEASE_W = 4;
  localparam int GAP_W = 2;

  // Reset sequence, in cycles after the reset ends
  localparam logic [RELEASE_W-1:0] FLAG_RISE = RELEASE_W'(0);
  localparam logic [RELEASE_W-1:0] TOGGLE_CLEAR = RELEASE_W'(3);
  localparam logic [RELEASE_W-1:0] FLAG_FALL = RELEASE_W'(6);
  localparam logic [RELEASE_W-1:0] MARKS_OPEN = RELEASE_W'(10);

  // Cycles from one accepted mark to the next, less one
  localparam logic [GAP_W-1:0] GAP_READY = GAP_W'(3);

  logic [RELEASE_W-1:0] release_r;
  logic [    GAP_W-1:0] gap_r;
  logic                 toggle_r;
  logic                 flag_r;
  logic                 accept;

  assign accept = i_rx_mark && release_r == MARKS_OPEN && gap_r == GAP_READY;

  // Count the cycles since the reset ended and since the last accepted mark
  always_ff @(posedge i_clk_ref) begin
    if (!i_ref_rst_n) begin
      release_r <= '0;
      gap_r     <= GAP_READY;
    end else begin
      if (release_r != MARKS_OPEN) begin
        release_r <= release_r + 1'b1;
      end
      if (accept) begin
        gap_r <= '0;
      end else if (gap_r != GAP_READY) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // The reset must not reach the toggle directly, because a toggle that falls from 1 to 0 is a
  // mark to the core. The toggle and the flag hold through the reset instead, and the sequence
  // after it raises the flag, clears the toggle three cycles later and drops the flag three cycles
  // after that, so the core sees the flag before the clear and the settled toggle before the flag
  // falls. The flag rises only after the reset ends, so a mark just before the reset still reaches
  // the core ahead of it.
  always_ff @(posedge i_clk_ref) begin
    if (i_ref_rst_n) begin
      if (release_r == FLAG_RISE) begin
        flag_r <= 1'b1;
      end else if (release_r == FLAG_FALL) begin
        flag_r <= 1'b0;
      end

      if (release_r == TOGGLE_CLEAR) begin
        toggle_r <= 1'b0;
      end else if (accept) begin
        toggle_r <= !toggle_r;
      end
    end
  end

  assign o_toggle = toggle_r;
  assign o_flag   = flag_r;

`ifndef SYNTHESIS
  // The toggle moves only for an accepted mark or for the clear under the flag
  a_toggle_cause :
  assert property (@(posedge i_clk_ref) disable iff (!i_ref_rst_n) $changed(
      toggle_r
  ) |-> $past(
      accept || (release_r == TOGGLE_CLEAR && flag_r)
  ));

  // Marks wait until the flag has been down for several cycles
  a_marks_after_flag :
  assert property (@(posedge i_clk_ref) disable iff (!i_ref_rst_n) accept |-> !flag_r);

  // Accepted marks are at least four cycles apart
  a_mark_gap :
  assert property (@(posedge i_clk_ref) disable iff (!i_ref_rst_n) accept |-> !$past(
      accept
  ) && !$past(
      accept, 2
  ) && !$past(
      accept, 3
  ));
`endif

endmodule
