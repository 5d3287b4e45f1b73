// Correlator

module mrl_corr
  import mrl_pkg::*;
  import mrl_corr_pkg::*;
#(
    parameter int NUM_CHANNELS_P = NUM_CHANNELS,
    parameter int NUM_LANES_P    = NUM_LANES
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_bb_valid,
    input  bb_sample_t                                        i_bb,
    input  sample_index_t                                     i_bb_index,
    input  logic                                              i_epoch,
    input  logic                                              i_cmd_valid,
    input  ch_cmd_t                                           i_cmd,
    input  logic                                              i_ffe_cmd_valid,
    input  ch_cmd_t                                           i_ffe_cmd,
    output logic          [NUM_CHANNELS_P-1:0]                o_cmd_busy,
    input  logic                                              i_loop_upd_valid,
    input  ch_upd_t                                           i_loop_upd,
    input  logic                                              i_ffe_upd_valid,
    input  ch_upd_t                                           i_ffe_upd,
    output logic          [NUM_CHANNELS_P-1:0]                o_mbox_track,
    output logic          [NUM_CHANNELS_P-1:0]                o_mbox_acquire,
    input  channel_t                                          i_loop_mbox_sel,
    output dump_t                                             o_loop_mbox,
    input  logic                                              i_loop_mbox_pop,
    input  channel_t                                          i_ffe_mbox_sel,
    output dump_t                                             o_ffe_mbox,
    input  logic                                              i_ffe_mbox_pop,
    output ch_status_t    [NUM_CHANNELS_P-1:0]                o_ch_status,
    output logic          [NUM_CHANNELS_P-1:0]                o_late_start,
    output logic          [NUM_CHANNELS_P-1:0]                o_went_idle,
    input  logic          [  NUM_PROFILES-1:0][DUMP_MS_W-1:0] i_profile_dump_ms,
    input  logic          [NUM_CHANNELS_P-1:0]                i_code_lock,
    input  logic          [NUM_CHANNELS_P-1:0]                i_carrier_lock,
    output logic                                              o_latch_done,
    output logic                                              o_latch_busy,
    input  logic                                              i_latch_release,
    input  channel_t                                          i_latch_rd_channel,
    output ch_meas_t                                          o_latch_rd_data
);

  localparam int SLOTS_P = NUM_CHANNELS_P / NUM_LANES_P;
  localparam int SLOT_W = (SLOTS_P > 1) ? $clog2(SLOTS_P) : 1;

  // Frame registers
  bb_sample_t                         sample_r;
  sample_index_t                      index_r;
  logic                               epoch_r;
  logic          [NUM_CHANNELS_P-1:0] code_lock_r;
  logic          [NUM_CHANNELS_P-1:0] carrier_lock_r;
  logic                               visiting_r;
  logic          [        SLOT_W-1:0] slot_r;
  logic                               latch_busy_r;
  logic                               latch_done_r;
  logic                               latch_filling_r;
  logic                               epoch_taken;
  logic                               pre_visit;
  logic          [        SLOT_W-1:0] pre_slot;
  sample_index_t                      pre_index;

  assign epoch_taken = i_bb_valid && i_epoch && !latch_busy_r;

  always_ff @(posedge i_clk) begin
    if (i_bb_valid) begin
      sample_r       <= i_bb;
      code_lock_r    <= i_code_lock;
      carrier_lock_r <= i_carrier_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      epoch_r <= 1'b0;
    end else if (i_bb_valid) begin
      index_r <= i_bb_index;
      epoch_r <= epoch_taken;
    end
  end

  // Step through the slots after each sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visiting_r <= 1'b0;
      slot_r     <= '0;
    end else if (i_bb_valid) begin
      visiting_r <= 1'b1;
      slot_r     <= '0;
    end else if (visiting_r) begin
      visiting_r <= int'(slot_r) != SLOTS_P - 1;
      slot_r     <= slot_r + 1'b1;
    end
  end

  // Point the lanes at the slot of the next cycle
  assign pre_visit = i_bb_valid || (visiting_r && int'(slot_r) != SLOTS_P - 1);
  assign pre_slot  = i_bb_valid ? '0 : slot_r + 1'b1;
  assign pre_index = i_bb_valid ? i_bb_index : index_r;

  // Hold the latch bank until the record is copied
  // A release that comes before the last slot is written is ignored, so the bank never frees half full.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_busy_r    <= 1'b0;
      latch_filling_r <= 1'b0;
      latch_done_r    <= 1'b0;
    end else begin
      if (epoch_taken) begin
        latch_busy_r <= 1'b1;
      end else if (i_latch_release && !latch_filling_r) begin
        latch_busy_r <= 1'b0;
      end
      if (epoch_taken) begin
        latch_filling_r <= 1'b1;
      end else if (latch_done_r) begin
        latch_filling_r <= 1'b0;
      end
      latch_done_r <= visiting_r && epoch_r && int'(slot_r) == SLOTS_P - 1;
    end
  end

  assign o_latch_busy = latch_busy_r;
  assign o_latch_done = latch_done_r;

  // Channel storage
  ch_state_t     [NUM_CHANNELS_P-1:0] state;
  rate_slot_t    [NUM_CHANNELS_P-1:0] rate;
  align_slot_t   [NUM_CHANNELS_P-1:0] align;
  dump_t         [NUM_CHANNELS_P-1:0] mbox;
  logic          [NUM_CHANNELS_P-1:0] mbox_pending;
  logic          [NUM_CHANNELS_P-1:0] visit_write;
  logic          [NUM_CHANNELS_P-1:0] rate_taken;
  logic          [NUM_CHANNELS_P-1:0] align_taken;
  logic          [NUM_CHANNELS_P-1:0] meta_write;
  logic          [NUM_CHANNELS_P-1:0] sums_write;
  logic          [NUM_CHANNELS_P-1:0] latch_write;
  logic          [NUM_CHANNELS_P-1:0] pop;
  logic          [NUM_CHANNELS_P-1:0] rate_loaded;
  logic          [NUM_CHANNELS_P-1:0] align_loaded;
  ch_meas_t      [NUM_CHANNELS_P-1:0] latch_bank_r;
  logic          [NUM_CHANNELS_P-1:0] latch_active_r;

  // Lane outputs
  ch_state_t     [   NUM_LANES_P-1:0] lane_state;
  dump_meta_t    [   NUM_LANES_P-1:0] lane_meta;
  ch_meas_t      [   NUM_LANES_P-1:0] lane_latch;
  logic          [   NUM_LANES_P-1:0] lane_latch_active;
  sums_t         [   NUM_LANES_P-1:0] lane_sums;

  // Observation points
  // Only the testbench reads these, by hierarchical name.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   NUM_LANES_P-1:0] lane_visit_valid;
  channel_t      [   NUM_LANES_P-1:0] lane_visit_channel;
  sample_index_t [   NUM_LANES_P-1:0] lane_visit_index;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < NUM_LANES_P; lane++) begin : g_lane
    ch_state_t   [SLOTS_P-1:0] slot_state;
    rate_slot_t  [SLOTS_P-1:0] slot_rate;
    align_slot_t [SLOTS_P-1:0] slot_align;
    logic        [SLOTS_P-1:0] slot_pending;
    logic        [SLOTS_P-1:0] slot_rate_loaded;
    logic        [SLOTS_P-1:0] slot_align_loaded;
    logic        [SLOTS_P-1:0] slot_code_lock;
    logic        [SLOTS_P-1:0] slot_carrier_lock;
    logic        [SLOTS_P-1:0] slot_write;
    logic        [SLOTS_P-1:0] slot_rate_taken;
    logic        [SLOTS_P-1:0] slot_align_taken;
    logic        [SLOTS_P-1:0] slot_meta_write;
    logic        [SLOTS_P-1:0] slot_latch_write;
    logic        [SLOTS_P-1:0] slot_sums_write;

    for (genvar slot = 0; slot < SLOTS_P; slot++) begin : g_slot
      localparam int CH = slot * NUM_LANES_P + lane;
      assign slot_state[slot]        = state[CH];
      assign slot_rate[slot]         = rate[CH];
      assign slot_align[slot]        = align[CH];
      assign slot_pending[slot]      = mbox_pending[CH];
      assign slot_rate_loaded[slot]  = rate_loaded[CH];
      assign slot_align_loaded[slot] = align_loaded[CH];
      assign slot_code_lock[slot]    = code_lock_r[CH];
      assign slot_carrier_lock[slot] = carrier_lock_r[CH];
      assign visit_write[CH]         = slot_write[slot];
      assign rate_taken[CH]          = slot_rate_taken[slot];
      assign align_taken[CH]         = slot_align_taken[slot];
      assign meta_write[CH]          = slot_meta_write[slot];
      assign latch_write[CH]         = slot_latch_write[slot];
      assign sums_write[CH]          = slot_sums_write[slot];
    end

    mrl_corr_lane #(
        .LANE_INDEX (lane),
        .NUM_LANES_P(NUM_LANES_P),
        .SLOTS_P    (SLOTS_P),
        .SLOT_W     (SLOT_W)
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_pre_visit      (pre_visit),
        .i_pre_slot       (pre_slot),
        .i_pre_index      (pre_index),
        .i_rate_loaded    (slot_rate_loaded),
        .i_align_loaded   (slot_align_loaded),
        .i_visit          (visiting_r),
        .i_slot           (slot_r),
        .i_sample         (sample_r),
        .i_index          (index_r),
        .i_epoch          (epoch_r),
        .i_code_lock      (slot_code_lock),
        .i_carrier_lock   (slot_carrier_lock),
        .i_profile_dump_ms(i_profile_dump_ms),
        .i_state          (slot_state),
        .i_rate           (slot_rate),
        .i_align          (slot_align),
        .i_mbox_pending   (slot_pending),
        .o_write          (slot_write),
        .o_state          (lane_state[lane]),
        .o_rate_taken     (slot_rate_taken),
        .o_align_taken    (slot_align_taken),
        .o_meta_write     (slot_meta_write),
        .o_meta           (lane_meta[lane]),
        .o_latch_write    (slot_latch_write),
        .o_latch          (lane_latch[lane]),
        .o_latch_active   (lane_latch_active[lane]),
        .o_sums_write     (slot_sums_write),
        .o_sums           (lane_sums[lane]),
        .o_visit_valid    (lane_visit_valid[lane]),
        .o_visit_channel  (lane_visit_channel[lane]),
        .o_visit_index    (lane_visit_index[lane])
    );
  end

  for (genvar ch = 0; ch < NUM_CHANNELS_P; ch++) begin : g_channel
    localparam int LANE = ch % NUM_LANES_P;

    assign pop[ch] = (i_loop_mbox_pop && int'(i_loop_mbox_sel) == ch)
                     || (i_ffe_mbox_pop && int'(i_ffe_mbox_sel) == ch);

    mrl_corr_channel #(
        .CHANNEL_INDEX(ch)
    ) u_channel (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_frame_start   (i_bb_valid),
        .i_frame_index   (i_bb_index),
        .i_last_index    (index_r),
        .i_fw_cmd_valid  (i_cmd_valid),
        .i_fw_cmd        (i_cmd),
        .i_ffe_cmd_valid (i_ffe_cmd_valid),
        .i_ffe_cmd       (i_ffe_cmd),
        .o_cmd_busy      (o_cmd_busy[ch]),
        .i_loop_upd_valid(i_loop_upd_valid),
        .i_loop_upd      (i_loop_upd),
        .i_ffe_upd_valid (i_ffe_upd_valid),
        .i_ffe_upd       (i_ffe_upd),
        .i_visit_write   (visit_write[ch]),
        .i_visit_state   (lane_state[LANE]),
        .i_rate_taken    (rate_taken[ch]),
        .i_align_taken   (align_taken[ch]),
        .i_meta_write    (meta_write[ch]),
        .i_meta          (lane_meta[LANE]),
        .i_sums_write    (sums_write[ch]),
        .i_sums          (lane_sums[LANE]),
        .i_pop           (pop[ch]),
        .o_state         (state[ch]),
        .o_rate          (rate[ch]),
        .o_align         (align[ch]),
        .o_rate_loaded   (rate_loaded[ch]),
        .o_align_loaded  (align_loaded[ch]),
        .o_mbox          (mbox[ch]),
        .o_mbox_pending  (mbox_pending[ch]),
        .o_late_start    (o_late_start[ch]),
        .o_went_idle     (o_went_idle[ch])
    );

    // Report state and pending dumps
    assign o_ch_status[ch].mode       = state[ch].mode;
    assign o_ch_status[ch].tag        = state[ch].tag;
    assign o_ch_status[ch].bit_synced = state[ch].bit_synced;
    assign o_ch_status[ch].profile    = state[ch].profile;
    assign o_ch_status[ch].spacing    = state[ch].spacing;
    assign o_mbox_track[ch]           = mbox_pending[ch] && mbox[ch].mode == MODE_TRACK;
    assign o_mbox_acquire[ch]         = mbox_pending[ch] && mbox[ch].mode == MODE_ACQUIRE;

    // Write the latch bank in the channel's own slot
    always_ff @(posedge i_clk) begin
      if (latch_write[ch]) begin
        latch_bank_r[ch]   <= lane_latch[LANE];
        latch_active_r[ch] <= lane_latch_active[LANE];
      end
    end
  end

  // Read ports
  always_comb begin
    o_loop_mbox     = '0;
    o_ffe_mbox      = '0;
    o_latch_rd_data = '0;
    if (int'(i_loop_mbox_sel) < NUM_CHANNELS_P) begin
      o_loop_mbox = mbox[i_loop_mbox_sel];
    end
    if (int'(i_ffe_mbox_sel) < NUM_CHANNELS_P) begin
      o_ffe_mbox = mbox[i_ffe_mbox_sel];
    end
    if (int'(i_latch_rd_channel) < NUM_CHANNELS_P) begin
      o_latch_rd_data = latch_bank_r[i_latch_rd_channel];

      // Show an idle or armed channel as idle with its tag only
      if (!latch_active_r[i_latch_rd_channel]) begin
        o_latch_rd_data     = '0;
        o_latch_rd_data.tag = latch_bank_r[i_latch_rd_channel].tag;
      end
    end
  end

`ifndef SYNTHESIS
  // Checker state for delivery and latch properties
  logic          [NUM_CHANNELS_P-1:0] visited_r;
  logic          [               2:0] since_valid_r;
  logic          [NUM_CHANNELS_P-1:0] latched_r;
  logic                               latch_settled_r;
  sample_index_t                      epoch_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visited_r       <= '0;
      since_valid_r   <= 3'd7;
      latched_r       <= '0;
      latch_settled_r <= 1'b0;
      epoch_index_r   <= '0;
    end else begin
      visited_r     <= i_bb_valid ? '0 : visited_r | visit_write;
      since_valid_r <= i_bb_valid ? 3'd0 : (since_valid_r == 3'd7 ? 3'd7 : since_valid_r + 1'b1);
      if (epoch_taken) begin
        latched_r       <= '0;
        latch_settled_r <= 1'b0;
        epoch_index_r   <= i_bb_index;
      end else begin
        latched_r <= latched_r | latch_write;
        if (latch_done_r) begin
          latch_settled_r <= 1'b1;
        end
      end
    end
  end

  function automatic logic visit_expected(int channel);
    return state[channel].running && channel / NUM_LANES_P < int'(slot_r);
  endfunction

`ifdef FORMAL
  logic formal_first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    formal_first_r <= 1'b0;
  end

  // Start in reset and keep the sample strobe at least a frame apart
  always_comb begin
    if (formal_first_r) begin
      assume (!i_rst_n);
    end
    assume (!(i_bb_valid && since_valid_r < 3'(FRAME_CYCLES - 1)));
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !formal_first_r) begin
      f_frame_fits : assert (!(visiting_r && since_valid_r != 3'(slot_r)));
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS_P; ch++) begin : g_formal
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !formal_first_r) begin
        // Lane-slot delivery
        f_visit_once : assert (!(visit_write[ch] && visited_r[ch]));
        f_visit_every_sample : assert (!(i_bb_valid && state[ch].running && !visited_r[ch]));
        f_visit_own_slot : assert (!(visit_write[ch] && int'(slot_r) != ch / NUM_LANES_P));
        f_visit_between_frames : assert (!(!visiting_r && visited_r[ch] != state[ch].running));
        f_visit_in_frame : assert (!(visiting_r && visited_r[ch] != visit_expected(ch)));

        // Latch atomicity
        f_latch_same_sample : assert (!(latch_write[ch] && index_r != epoch_index_r));
        f_latch_complete : assert (!(latch_done_r && !latched_r[ch]));
        f_latch_only_busy : assert (!(latch_write[ch] && !latch_busy_r));
        f_latch_frozen : assert (!(latch_write[ch] && latch_settled_r));
      end
    end
  end
`else
  // Assertions
  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bb_valid |-> since_valid_r >= 3'(FRAME_CYCLES - 1));

  a_release_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_latch_release |-> !latch_filling_r);

  a_epoch_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bb_valid && i_epoch |-> !latch_busy_r);

  for (genvar ch = 0; ch < NUM_CHANNELS_P; ch++) begin : g_check
    a_visit_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_write[ch] |-> !visited_r[ch]);

    a_visit_every_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bb_valid && state[ch].running |-> visited_r[ch]);

    a_visit_own_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        visit_write[ch] |-> int'(slot_r) == ch / NUM_LANES_P);

    a_latch_same_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        latch_write[ch] |-> index_r == epoch_index_r);

    a_latch_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) latch_done_r |-> latched_r[ch]);

    a_latch_only_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) latch_write[ch] |-> latch_busy_r);

    a_latch_frozen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) latch_write[ch] |-> !latch_settled_r);
  end
`endif
`endif

endmodule
