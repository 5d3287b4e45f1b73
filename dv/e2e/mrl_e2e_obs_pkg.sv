// End-to-end observation records

`timescale 1ns / 1ps

package mrl_e2e_obs_pkg;
  import mrl_pkg::*;

  typedef struct {
    int channel;
    longint first_index;
    longint last_index;
  } visit_run_t;

  typedef struct {
    ch_upd_t update;
    bit from_handover;
    longint cycle;
  } update_seen_t;

  typedef struct {
    int channel;
    dump_t dump;
  } dump_seen_t;

  typedef struct {
    ch_cmd_t command;
    bit from_handover;
    longint cycle;
    longint apply_index;
  } command_seen_t;

  // Per-channel visit runs: a new run opens whenever a visit does not follow the previous index
  longint last_visit[NUM_CHANNELS];
  longint visit_count[NUM_CHANNELS];
  visit_run_t runs[$];
  int lane_errors;
  int repeat_errors;
  string first_visit_error;

  update_seen_t updates[$];
  command_seen_t commands[$];
  command_seen_t waiting_commands[$];
  dump_seen_t dumps[$];

  longint bb_strobes;
  longint last_bb_index;
  longint first_bb_cycle;
  longint first_bb_index;

  function automatic void clear();
    foreach (last_visit[ch]) begin
      last_visit[ch] = -1;
      visit_count[ch] = 0;
    end
    runs.delete();
    lane_errors = 0;
    repeat_errors = 0;
    first_visit_error = "";
    updates.delete();
    commands.delete();
    waiting_commands.delete();
    dumps.delete();
    bb_strobes = 0;
    last_bb_index = -1;
    first_bb_cycle = -1;
    first_bb_index = -1;
  endfunction

  function automatic void note_visit_error(string text);
    if (first_visit_error == "") first_visit_error = text;
  endfunction

  function automatic void visit(int lane, int channel, longint index);
    if (channel % NUM_LANES != lane) begin
      lane_errors++;
      note_visit_error($sformatf("channel %0d visited in lane %0d", channel, lane));
    end
    if (visit_count[channel] > 0 && index <= last_visit[channel]) begin
      repeat_errors++;
      note_visit_error($sformatf("channel %0d visited sample %0d after %0d", channel, index,
                                 last_visit[channel]));
    end
    if (visit_count[channel] == 0 || index != last_visit[channel] + 1)
      runs.push_back('{channel: channel, first_index: index, last_index: index});
    else
      foreach (runs[r])
        if (runs[runs.size()-1-r].channel == channel) begin
          runs[runs.size()-1-r].last_index = index;
          break;
        end
    last_visit[channel] = index;
    visit_count[channel]++;
  endfunction

  // Runs of one channel that overlap [first, last]
  function automatic int runs_in(int channel, longint first, longint last);
    int count;
    count = 0;
    foreach (runs[r])
      if (runs[r].channel == channel && runs[r].last_index >= first && runs[r].first_index <= last)
        count++;
    return count;
  endfunction
endpackage
