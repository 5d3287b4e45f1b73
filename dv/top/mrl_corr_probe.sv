// Correlator observation probe

module mrl_corr_probe #(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [LANES-1:0] i_visit_valid,
    input logic [LANES*mrl_pkg::CHANNEL_W-1:0] i_visit_channel,
    input logic [LANES*mrl_pkg::SAMPLE_INDEX_W-1:0] i_visit_index,
    input logic i_cmd_valid,
    input mrl_pkg::ch_cmd_t i_cmd,
    input logic i_loop_upd_valid,
    input mrl_pkg::ch_upd_t i_loop_upd,
    input mrl_pkg::channel_t i_loop_mbox_sel,
    input logic i_loop_mbox_pop,
    input mrl_pkg::dump_t i_loop_mbox,
    input logic i_bb_valid,
    input mrl_pkg::sample_index_t i_bb_index,
    input logic [mrl_pkg::NUM_CHANNELS-1:0] i_code_lock,
    input logic [mrl_pkg::NUM_CHANNELS-1:0] i_carrier_lock,
    input logic [mrl_pkg::NUM_CHANNELS-1:0] i_cmd_busy,
    input logic [mrl_pkg::NUM_CHANNELS-1:0] i_late_start,
    input logic [mrl_pkg::NUM_CHANNELS-1:0] i_went_idle,
    input logic i_latch_busy
);
  import mrl_monitor_pkg::*;

  localparam longint SERVICE_CYCLES = 256;

  longint service_from[mrl_pkg::NUM_CHANNELS];
  logic rst_n_q = 1'b0;
  logic latch_busy_q = 1'b0;

  initial begin
    bound_monitors++;
    foreach (service_from[ch]) service_from[ch] = -1;
  end

  // Record visits, commands, updates and mailbox pops
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (i_visit_valid[l])
          visits.push_back('{lane: l,
                             channel: int'(i_visit_channel[l*mrl_pkg::CHANNEL_W+:mrl_pkg::CHANNEL_W]),
                             index: i_visit_index[l*mrl_pkg::SAMPLE_INDEX_W+:mrl_pkg::SAMPLE_INDEX_W],
                             cycle: mrl_apb_pkg::bench_cycle});
      end
      if (i_bb_valid) locks_at[i_bb_index] = {i_carrier_lock, i_code_lock};
      if (i_cmd_valid) commands.push_back('{command: i_cmd, cycle: mrl_apb_pkg::bench_cycle});
      if (i_loop_upd_valid) updates.push_back('{update: i_loop_upd, cycle: mrl_apb_pkg::bench_cycle});
      if (i_loop_mbox_pop)
        mailbox_pops.push_back('{dump: i_loop_mbox, channel: int'(i_loop_mbox_sel),
                                 cycle: mrl_apb_pkg::bench_cycle});
      cmd_busy_before = cmd_busy_now;
      cmd_busy_now = i_cmd_busy;
    end
  end

  // Cover the channel command and loop service points
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (|i_late_start) mrl_cover_pkg::hit(mrl_cover_pkg::LATE_START);
      if (i_cmd_valid && i_cmd.op == mrl_pkg::CMD_IDLE && i_cmd_busy[i_cmd.channel] && !i_bb_valid)
        mrl_cover_pkg::hit(mrl_cover_pkg::IDLE_REPLACES_WAITING);
      for (int ch = 0; ch < mrl_pkg::NUM_CHANNELS; ch++) begin
        if (i_went_idle[ch] && service_from[ch] >= 0 &&
            mrl_apb_pkg::bench_cycle - service_from[ch] <= SERVICE_CYCLES)
          mrl_cover_pkg::hit(mrl_cover_pkg::DUMP_IN_SERVICE_AT_IDLE);
        if (i_went_idle[ch]) service_from[ch] = -1;
      end
      if (i_loop_upd_valid) service_from[i_loop_upd.channel] = -1;
      if (i_loop_mbox_pop) service_from[i_loop_mbox_sel] = mrl_apb_pkg::bench_cycle;
    end else begin
      foreach (service_from[ch]) service_from[ch] = -1;
    end
    if (!i_rst_n && rst_n_q && latch_busy_q) mrl_cover_pkg::hit(mrl_cover_pkg::RESET_DURING_COPY);
    rst_n_q <= i_rst_n;
    latch_busy_q <= i_latch_busy;
  end
endmodule

bind mrl_corr mrl_corr_probe #(
    .LANES(NUM_LANES_P)
) u_corr_probe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_visit_valid(lane_visit_valid),
    .i_visit_channel(lane_visit_channel),
    .i_visit_index(lane_visit_index),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd(i_cmd),
    .i_loop_upd_valid(i_loop_upd_valid),
    .i_loop_upd(i_loop_upd),
    .i_loop_mbox_sel(i_loop_mbox_sel),
    .i_loop_mbox_pop(i_loop_mbox_pop),
    .i_loop_mbox(o_loop_mbox),
    .i_bb_valid(i_bb_valid),
    .i_bb_index(i_bb_index),
    .i_code_lock(i_code_lock),
    .i_carrier_lock(i_carrier_lock),
    .i_cmd_busy(o_cmd_busy),
    .i_late_start(o_late_start),
    .i_went_idle(o_went_idle),
    .i_latch_busy(o_latch_busy)
);
