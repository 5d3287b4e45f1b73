// Correlator channel state and slots

module mrl_corr_channel
  import mrl_pkg::*;
  import mrl_corr_pkg::*;
#(
    parameter int CHANNEL_INDEX = 0
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_frame_start,
    input  sample_index_t i_frame_index,
    input  sample_index_t i_last_index,
    input  logic          i_fw_cmd_valid,
    input  ch_cmd_t       i_fw_cmd,
    input  logic          i_ffe_cmd_valid,
    input  ch_cmd_t       i_ffe_cmd,
    output logic          o_cmd_busy,
    input  logic          i_loop_upd_valid,
    input  ch_upd_t       i_loop_upd,
    input  logic          i_ffe_upd_valid,
    input  ch_upd_t       i_ffe_upd,
    input  logic          i_visit_write,
    input  ch_state_t     i_visit_state,
    input  logic          i_rate_taken,
    input  logic          i_align_taken,
    input  logic          i_meta_write,
    input  dump_meta_t    i_meta,
    input  logic          i_sums_write,
    input  sums_t         i_sums,
    input  logic          i_pop,
    output ch_state_t     o_state,
    output rate_slot_t    o_rate,
    output align_slot_t   o_align,
    output logic          o_rate_loaded,
    output logic          o_align_loaded,
    output dump_t         o_mbox,
    output logic          o_mbox_pending,
    output logic          o_late_start,
    output logic          o_went_idle
);

  localparam channel_t CHANNEL = CHANNEL_W'(CHANNEL_INDEX);

  ch_state_t                    state_r;
  ch_state_t                    state_nxt;
  ch_state_t                    state_cmd;
  logic                         cmd_valid_r;
  rate_slot_t                   rate_r;
  rate_slot_t                   rate_nxt;
  align_slot_t                  align_r;
  align_slot_t                  align_nxt;
  dump_meta_t                   meta_r;
  sums_t                        sums_r;
  logic                         pending_r;
  logic                         pending_nxt;
  logic                         late_start_r;
  logic          [         9:0] start_g1;
  logic          [         9:0] start_g2;
  logic          [WINDOW_W-1:0] start_window;
  logic                         went_idle_r;

  run_tag_t                     current_tag;
  logic                         fw_current;
  logic                         ffe_current;
  logic                         fw_hit;
  logic                         ffe_hit;
  logic                         incoming_valid;
  ch_cmd_t                      incoming;
  logic                         cmd_accept;
  logic                         cmd_apply;
  sample_index_t                start_index_r;
  logic                         apply_idle;
  logic                         apply_late;
  logic                         loop_hit;
  logic                         ffe_upd_hit;
  logic                         loop_upd_current;
  logic                         ffe_upd_current;
  logic                         upd_accept;
  logic                         rate_load;
  logic                         align_load;

  // The channel field is decoded before the command and the update are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  ch_cmd_t                      cmd_r;
  ch_upd_t                      upd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop tagged commands of an earlier run
  // In a frame start cycle the slot can change the tag, so the tag after the slot is used.
  assign current_tag = i_frame_start ? state_cmd.tag : state_r.tag;
  assign fw_current = !i_fw_cmd.tag_valid || i_fw_cmd.tag == current_tag;
  assign ffe_current = !i_ffe_cmd.tag_valid || i_ffe_cmd.tag == current_tag;

  // Pick this channel's command, idle first
  assign fw_hit = i_fw_cmd_valid && i_fw_cmd.channel == CHANNEL && i_fw_cmd.op != CMD_NONE
                  && fw_current;
  assign ffe_hit = i_ffe_cmd_valid && i_ffe_cmd.channel == CHANNEL && i_ffe_cmd.op != CMD_NONE
                   && ffe_current;

  always_comb begin
    incoming_valid = fw_hit || ffe_hit;
    incoming       = i_fw_cmd;
    if (ffe_hit && (!fw_hit || (i_ffe_cmd.op == CMD_IDLE && i_fw_cmd.op != CMD_IDLE))) begin
      incoming = i_ffe_cmd;
    end
  end

  // Fill the command slot
  // A slot that empties at this frame start can take the next command in the same cycle.
  assign cmd_accept = incoming_valid && (incoming.op == CMD_IDLE || !cmd_valid_r || i_frame_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else if (cmd_accept) begin
      cmd_valid_r <= 1'b1;
    end else if (i_frame_start) begin
      cmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      cmd_r <= incoming;
    end
  end

  // Keep the start index apart from the slot
  // An armed channel compares it at every frame start while later commands pass through the slot,
  // so only a command that finds the channel idle when it applies may replace it. An idle channel
  // with an empty slot follows the command input instead of a reset. Its compares reach the mode and
  // the tag, and this keeps them known in a gate-level run from X at no gate cost.
  always_ff @(posedge i_clk) begin
    if (state_cmd.mode == MODE_IDLE && (cmd_accept || !cmd_valid_r)) begin
      start_index_r <= incoming.start_index;
    end
  end

  assign o_cmd_busy = cmd_valid_r;

  // Apply the slot at the frame start
  assign cmd_apply = i_frame_start && cmd_valid_r;
  assign apply_idle = cmd_apply && cmd_r.op == CMD_IDLE;
  assign apply_late = cmd_apply && cmd_r.op == CMD_START && state_r.mode == MODE_IDLE
                      && (cmd_r.mode == MODE_ACQUIRE || cmd_r.mode == MODE_TRACK)
                      && start_index_r < i_frame_index;

  always_comb begin
    state_cmd = state_r;
    if (cmd_apply) begin
      case (cmd_r.op)
        CMD_IDLE: begin
          state_cmd.mode    = MODE_IDLE;
          state_cmd.tag     = state_r.tag + 1'b1;
          state_cmd.armed   = 1'b0;
          state_cmd.running = 1'b0;
          state_cmd.restart = 1'b0;
        end
        CMD_START: begin
          if (state_r.mode == MODE_IDLE
              && (cmd_r.mode == MODE_ACQUIRE || cmd_r.mode == MODE_TRACK)) begin
            state_cmd.mode            = cmd_r.mode;
            state_cmd.tag             = state_r.tag + 1'b1;
            state_cmd.armed           = 1'b1;
            state_cmd.running         = 1'b0;
            state_cmd.restart         = 1'b1;
            state_cmd.chip            = '0;
            state_cmd.code_phase      = cmd_r.code_phase;
            state_cmd.code_step       = cmd_r.code_step;
            state_cmd.carrier_phase   = {{NCO_W{1'b0}}, cmd_r.carrier_phase};
            state_cmd.carrier_step    = cmd_r.carrier_step;
            state_cmd.ms_in_bit       = '0;
            state_cmd.bit_count       = '0;
            state_cmd.bit_synced      = 1'b0;
            state_cmd.spacing         = cmd_r.spacing;
            state_cmd.spacing_pending = 1'b0;
            state_cmd.spacing_next    = cmd_r.spacing;
            state_cmd.profile         = cmd_r.profile;
            state_cmd.profile_pending = 1'b0;
            state_cmd.profile_next    = cmd_r.profile;
            state_cmd.dump_ms         = '0;

            // Late start returns to idle with a second tag step
            if (start_index_r < i_frame_index) begin
              state_cmd.mode = MODE_IDLE;
              state_cmd.tag = state_r.tag + RUN_TAG_W'(2);
              state_cmd.armed = 1'b0;
              state_cmd.restart = 1'b0;
            end
          end
        end
        CMD_RATES: begin
          if (state_r.mode != MODE_IDLE) begin
            state_cmd.code_step    = cmd_r.code_step;
            state_cmd.carrier_step = cmd_r.carrier_step;
          end
        end
        CMD_PROFILE: begin
          if (state_r.mode != MODE_IDLE) begin
            if (state_r.bit_synced) begin
              state_cmd.profile_pending = 1'b1;
              state_cmd.profile_next    = cmd_r.profile;
            end else begin
              state_cmd.profile         = cmd_r.profile;
              state_cmd.profile_pending = 1'b0;
            end
          end
        end
        CMD_SPACING: begin
          if (state_r.mode != MODE_IDLE) begin
            state_cmd.spacing_pending = 1'b1;
            state_cmd.spacing_next    = cmd_r.spacing;
          end
        end
        default: ;
      endcase
    end

    // Start an armed channel on its own sample
    if (state_cmd.armed && start_index_r == i_frame_index) begin
      state_cmd.armed   = 1'b0;
      state_cmd.running = 1'b1;
    end
  end

  // Load the G1/G2 window at arming
  mrl_code_gen u_code_gen (
      .i_load   (1'b1),
      .i_seed   (cmd_r.g2_seed),
      .i_advance(1'b0),
      .i_g1     (state_r.g1),
      .i_g2     (state_r.g2),
      .i_window (state_r.window),
      .o_g1     (start_g1),
      .o_g2     (start_g2),
      .o_window (start_window)
  );

  always_comb begin
    state_nxt = state_r;
    if (i_visit_write) begin
      state_nxt = i_visit_state;
    end else if (i_frame_start) begin
      state_nxt = state_cmd;
      if (cmd_apply && cmd_r.op == CMD_START && state_r.mode == MODE_IDLE) begin
        state_nxt.g1     = start_g1;
        state_nxt.g2     = start_g2;
        state_nxt.window = start_window;
      end
    end
  end

  // Reset only the control fields
  // The counters, phases and steps of a channel are loaded by every start before a visit reads
  // them, and an idle channel shows none of them, so they skip the reset to save its gates.
  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    if (!i_rst_n) begin
      state_r.mode            <= MODE_IDLE;
      state_r.tag             <= '0;
      state_r.armed           <= 1'b0;
      state_r.running         <= 1'b0;
      state_r.restart         <= 1'b0;
      state_r.bit_synced      <= 1'b0;
      state_r.spacing         <= SPACING_HALF;
      state_r.spacing_pending <= 1'b0;
      state_r.profile         <= '0;
      state_r.profile_pending <= 1'b0;
    end
  end

  // Take scheduled updates with the current tag
  assign loop_hit = i_loop_upd_valid && i_loop_upd.channel == CHANNEL;
  assign ffe_upd_hit = i_ffe_upd_valid && i_ffe_upd.channel == CHANNEL;
  assign upd = ffe_upd_hit ? i_ffe_upd : i_loop_upd;

  // Compare both tags before the pick, so the load enables do not wait for the data multiplexer
  assign loop_upd_current = i_loop_upd.tag == state_r.tag;
  assign ffe_upd_current = i_ffe_upd.tag == state_r.tag;
  assign upd_accept = state_r.running
                      && (ffe_upd_hit ? ffe_upd_current : loop_hit && loop_upd_current);
  assign rate_load = upd_accept && (upd.kind == UPD_RATES || upd.kind == UPD_TRACK);
  assign align_load = upd_accept && upd.kind == UPD_ALIGN;

  always_comb begin
    rate_nxt  = rate_r;
    align_nxt = align_r;
    if (i_rate_taken) begin
      rate_nxt.valid = 1'b0;
    end
    if (i_align_taken) begin
      align_nxt.valid = 1'b0;
    end
    if (rate_load) begin
      rate_nxt.valid        = 1'b1;
      rate_nxt.track        = upd.kind == UPD_TRACK;
      rate_nxt.apply_index  = upd.apply_index;
      rate_nxt.code_step    = upd.code_step;
      rate_nxt.carrier_step = upd.carrier_step;
    end
    if (align_load) begin
      align_nxt.valid       = 1'b1;
      align_nxt.apply_index = upd.apply_index;
      align_nxt.ms_offset   = upd.ms_offset;
    end
    if (apply_idle) begin
      rate_nxt.valid  = 1'b0;
      align_nxt.valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    rate_r  <= rate_nxt;
    align_r <= align_nxt;
    if (!i_rst_n) begin
      rate_r.valid  <= 1'b0;
      align_r.valid <= 1'b0;
    end
  end

  // Hold the mailbox
  always_comb begin
    pending_nxt = pending_r;
    if (i_pop) begin
      pending_nxt = 1'b0;
    end
    if (i_sums_write) begin
      pending_nxt = 1'b1;
    end
    if (apply_idle) begin
      pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_meta_write) begin
      meta_r <= i_meta;
    end
    if (i_sums_write) begin
      sums_r <= i_sums;
    end
  end

  always_comb begin
    o_mbox.tag          = meta_r.tag;
    o_mbox.mode         = meta_r.mode;
    o_mbox.profile      = meta_r.profile;
    o_mbox.length_ms    = meta_r.length_ms;
    o_mbox.spacing      = meta_r.spacing;
    o_mbox.bit_synced   = meta_r.bit_synced;
    o_mbox.ms_in_bit    = meta_r.ms_in_bit;
    o_mbox.bit_count    = meta_r.bit_count;
    o_mbox.sample_index = meta_r.sample_index;
    o_mbox.ie           = sums_r.ie;
    o_mbox.qe           = sums_r.qe;
    o_mbox.ip           = sums_r.ip;
    o_mbox.qp           = sums_r.qp;
    o_mbox.il           = sums_r.il;
    o_mbox.ql           = sums_r.ql;
  end

  assign o_rate_loaded  = rate_load;
  assign o_align_loaded = align_load;
  assign o_mbox_pending = pending_r;
  assign o_state        = state_r;
  assign o_rate         = rate_r;
  assign o_align        = align_r;

  // Pulse the status events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_start_r <= 1'b0;
      went_idle_r  <= 1'b0;
    end else begin
      late_start_r <= apply_late;
      went_idle_r  <= apply_idle;
    end
  end

  assign o_late_start = late_start_r;
  assign o_went_idle  = went_idle_r;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Assertions
  a_visit_outside_command_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_visit_write && i_frame_start));

  a_busy_slot_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      incoming_valid && cmd_valid_r && !i_frame_start |-> incoming.op == CMD_IDLE);

  a_no_dump_into_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_meta_write && pending_r));

  a_slot_tag_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_valid_r && cmd_r.tag_valid |-> cmd_r.tag == state_r.tag);

  a_commands_not_colliding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_hit && ffe_hit |-> i_fw_cmd.op == CMD_IDLE || i_ffe_cmd.op == CMD_IDLE);

  a_update_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_accept |-> upd.apply_index > (i_frame_start ? i_frame_index : i_last_index));
`endif
`endif

endmodule
