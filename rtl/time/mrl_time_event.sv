// Event timestamps

module mrl_time_event
  import mrl_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  cycle_t       i_cycle,
    input  logic         i_event,
    output logic         o_event_push,
    output cycle_t       o_event_stamp,
    output logic   [7:0] o_event_merged,
    output logic         o_event_merge
);

  localparam int SYNC_STAGES = 2;
  localparam int EVENT_WINDOW = 64;
  localparam int WINDOW_W = 7;

  logic                  event_sync;
  logic   [         1:0] settle_r;
  logic                  event_prev_r;
  logic                  event_open_r;
  logic   [WINDOW_W-1:0] event_window_r;
  cycle_t                event_stamp_r;
  logic   [         7:0] event_merged_r;
  logic                  event_rise;
  logic                  event_close;
  logic   [         7:0] event_merged_sum;

  // Synchronize the event pin
  mrl_sync #(
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_event_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_event),
      .o_sync (event_sync)
  );

  // Mark the first two cycles after reset. The synchronizer's first flop is not reset, so in cycle 0
  // its output carries a sample taken in reset, which must not act as the low sample of an event.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      settle_r <= {settle_r[0], 1'b1};
    end
  end

  assign event_rise = event_sync && !event_prev_r;
  assign event_close = event_open_r && event_window_r == WINDOW_W'(EVENT_WINDOW - 2);
  assign event_merged_sum = (event_rise && event_merged_r != 8'hFF) ?
      event_merged_r + 1'b1 : event_merged_r;

  // Open, merge and close the event window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_prev_r   <= 1'b1;
      event_open_r   <= 1'b0;
      event_window_r <= '0;
      event_stamp_r  <= '0;
      event_merged_r <= '0;
    end else begin
      event_prev_r <= event_sync || !settle_r[1];
      if (event_open_r) begin
        event_window_r <= event_window_r + 1'b1;
        event_merged_r <= event_merged_sum;
        if (event_close) begin
          event_open_r <= 1'b0;
        end
      end else if (event_rise) begin
        event_open_r   <= 1'b1;
        event_window_r <= '0;
        event_merged_r <= '0;
        event_stamp_r  <= i_cycle - cycle_t'(SYNC_STAGES);
      end
    end
  end

  assign o_event_push   = event_close;
  assign o_event_stamp  = event_stamp_r;
  assign o_event_merged = event_merged_sum;
  assign o_event_merge  = event_rise && event_open_r;

`ifdef FORMAL
  logic formal_past_valid = 1'b0;

  always @(posedge i_clk) begin
    formal_past_valid <= 1'b1;
  end

  // Close the window on the push
  always @(posedge i_clk) begin
    if (formal_past_valid && $past(i_rst_n) && i_rst_n) begin
      assert (!$past(o_event_push) || !event_open_r);
    end
  end
`else
`ifndef SYNTHESIS
  // Window invariants
  property p_push_closes_window;
    @(posedge i_clk) disable iff (!i_rst_n) o_event_push |=> !event_open_r;
  endproperty
  assert property (p_push_closes_window);
`endif
`endif

endmodule
