// Loop bench interface

interface loop_if (
    input logic clk
);
  import mrl_pkg::*;
  import mrl_loop_pkg::*;

  logic rst_n;
  loop_cfg_t cfg;
  logic [NUM_CHANNELS-1:0] mbox_track;
  channel_t mbox_sel;
  dump_t mbox;
  logic mbox_pop;
  ch_status_t [NUM_CHANNELS-1:0] ch_status;
  logic [NUM_CHANNELS-1:0] went_idle;
  logic upd_valid;
  ch_upd_t upd;
  logic init_valid;
  loop_init_t init;
  logic [NUM_CHANNELS-1:0] code_lock;
  logic [NUM_CHANNELS-1:0] carrier_lock;
  logic [NUM_CHANNELS-1:0] lock_lost;
  loop_stat_req_t stat_req;
  logic [31:0] stat;
  logic bit_pop;
  logic bit_flush;
  logic bit_valid;
  data_bit_t bit_entry;
  logic [7:0] bit_level;
  logic bit_overflow;

  // Mailbox read port, combinational as in the correlator
  dump_t mbox_table[NUM_CHANNELS];
  assign mbox = mbox_table[mbox_sel];
endinterface
