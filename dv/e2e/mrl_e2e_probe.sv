// Correlator observation probe

`timescale 1ns / 1ps

module mrl_e2e_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic [mrl_pkg::NUM_LANES-1:0] i_visit_valid,
    input logic [mrl_pkg::NUM_LANES*mrl_pkg::CHANNEL_W-1:0] i_visit_channel,
    input logic [mrl_pkg::NUM_LANES*mrl_pkg::SAMPLE_INDEX_W-1:0] i_visit_index,
    input logic i_bb_valid,
    input mrl_pkg::sample_index_t i_bb_index,
    input logic i_cmd_valid,
    input mrl_pkg::ch_cmd_t i_cmd,
    input logic i_ffe_cmd_valid,
    input mrl_pkg::ch_cmd_t i_ffe_cmd,
    input logic i_loop_upd_valid,
    input mrl_pkg::ch_upd_t i_loop_upd,
    input logic i_ffe_upd_valid,
    input mrl_pkg::ch_upd_t i_ffe_upd,
    input mrl_pkg::channel_t i_loop_mbox_sel,
    input logic i_loop_mbox_pop,
    input mrl_pkg::dump_t i_loop_mbox
);
  import mrl_pkg::*;
  import mrl_e2e_obs_pkg::*;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Record lane visits
      for (int l = 0; l < NUM_LANES; l++)
        if (i_visit_valid[l])
          visit(l, int'(i_visit_channel[l*CHANNEL_W+:CHANNEL_W]),
                longint'(i_visit_index[l*SAMPLE_INDEX_W+:SAMPLE_INDEX_W]));

      // Give waiting commands the index of the next baseband strobe
      if (i_bb_valid) begin
        foreach (waiting_commands[k]) begin
          waiting_commands[k].apply_index = longint'(i_bb_index);
          commands.push_back(waiting_commands[k]);
        end
        waiting_commands.delete();
        if (bb_strobes == 0) begin
          first_bb_cycle = mrl_apb_pkg::bench_cycle;
          first_bb_index = longint'(i_bb_index);
        end
        bb_strobes++;
        last_bb_index = longint'(i_bb_index);
      end

      // Record commands and scheduled updates
      if (i_cmd_valid && i_cmd.op != CMD_NONE)
        waiting_commands.push_back('{command: i_cmd, from_handover: 0,
                                     cycle: mrl_apb_pkg::bench_cycle, apply_index: -1});
      if (i_ffe_cmd_valid && i_ffe_cmd.op != CMD_NONE)
        waiting_commands.push_back('{command: i_ffe_cmd, from_handover: 1,
                                     cycle: mrl_apb_pkg::bench_cycle, apply_index: -1});
      if (i_loop_upd_valid)
        updates.push_back('{update: i_loop_upd, from_handover: 0, cycle: mrl_apb_pkg::bench_cycle});
      if (i_ffe_upd_valid)
        updates.push_back('{update: i_ffe_upd, from_handover: 1, cycle: mrl_apb_pkg::bench_cycle});
      if (i_loop_mbox_pop) dumps.push_back('{channel: int'(i_loop_mbox_sel), dump: i_loop_mbox});
    end
  end
endmodule

bind mrl_corr mrl_e2e_probe u_e2e_probe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_visit_valid(lane_visit_valid),
    .i_visit_channel(lane_visit_channel),
    .i_visit_index(lane_visit_index),
    .i_bb_valid(i_bb_valid),
    .i_bb_index(i_bb_index),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd(i_cmd),
    .i_ffe_cmd_valid(i_ffe_cmd_valid),
    .i_ffe_cmd(i_ffe_cmd),
    .i_loop_upd_valid(i_loop_upd_valid),
    .i_loop_upd(i_loop_upd),
    .i_ffe_upd_valid(i_ffe_upd_valid),
    .i_ffe_upd(i_ffe_upd),
    .i_loop_mbox_sel(i_loop_mbox_sel),
    .i_loop_mbox_pop(i_loop_mbox_pop),
    .i_loop_mbox(o_loop_mbox)
);
