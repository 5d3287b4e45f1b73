// Observation records shared by bound monitors

package mrl_monitor_pkg;
  import mrl_pkg::*;

  typedef struct {
    int lane;
    int channel;
    bit [63:0] index;
    longint cycle;
  } visit_t;

  typedef struct {
    ch_upd_t update;
    longint cycle;
  } update_event_t;

  typedef struct {
    dump_t dump;
    int channel;
    longint cycle;
  } mailbox_event_t;

  typedef struct {
    ch_cmd_t command;
    longint cycle;
  } command_event_t;

  visit_t visits[$];
  update_event_t updates[$];
  mailbox_event_t mailbox_pops[$];
  command_event_t commands[$];

  // Lock inputs of the correlator in the baseband strobe cycle of each sample
  bit [2*NUM_CHANNELS-1:0] locks_at[bit [63:0]];
  int bound_monitors;

  // Command slot flags of the last two cycles
  bit [NUM_CHANNELS-1:0] cmd_busy_now;
  bit [NUM_CHANNELS-1:0] cmd_busy_before;
endpackage
