// Tracking loop engine

module mrl_loop
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  loop_cfg_t                             i_cfg,
    input  logic           [    NUM_CHANNELS-1:0] i_mbox_track,
    output channel_t                              o_mbox_sel,
    input  dump_t                                 i_mbox,
    output logic                                  o_mbox_pop,
    input  ch_status_t     [    NUM_CHANNELS-1:0] i_ch_status,
    input  logic           [    NUM_CHANNELS-1:0] i_went_idle,
    output logic                                  o_upd_valid,
    output ch_upd_t                               o_upd,
    input  logic                                  i_init_valid,
    input  loop_init_t                            i_init,
    output logic           [    NUM_CHANNELS-1:0] o_code_lock,
    output logic           [    NUM_CHANNELS-1:0] o_carrier_lock,
    output logic           [    NUM_CHANNELS-1:0] o_lock_lost,
    input  loop_stat_req_t                        i_stat_req,
    output logic           [                31:0] o_stat,
    input  logic                                  i_bit_pop,
    input  logic                                  i_bit_flush,
    output logic                                  o_bit_valid,
    output data_bit_t                             o_bit,
    output logic           [BIT_FIFO_LEVEL_W-1:0] o_bit_level,
    output logic                                  o_bit_overflow
);

  typedef enum logic [1:0] {
    A_IDLE,
    A_SELECT,
    A_LOAD,
    A_SERVE
  } arb_state_e;

  logic [NUM_CHANNELS-1:0] started_r;
  logic [NUM_CHANNELS-1:0] carrier_lock_r;
  logic [NUM_CHANNELS-1:0] code_lock_r;
  logic [NUM_CHANNELS-1:0] init_pending_r;
  run_tag_t init_tag_r[NUM_CHANNELS];
  logic signed [NCO_W-1:0] init_carrier_r[NUM_CHANNELS];
  logic [NCO_W-1:0] init_code_r[NUM_CHANNELS];

  arb_state_e arb_r;
  channel_t channel_r;
  channel_t next_start_r;
  run_tag_t tag_r;
  sample_index_t sample_index_r;

  // Round-robin pick from the channel after the last served
  channel_t pick;
  logic pick_valid;

  always_comb begin
    pick = next_start_r;
    pick_valid = 1'b0;
    for (int k = NUM_CHANNELS - 1; k >= 0; k--) begin
      if (i_mbox_track[CHANNEL_W'(next_start_r+CHANNEL_W'(k))]) begin
        pick = CHANNEL_W'(next_start_r + CHANNEL_W'(k));
        pick_valid = 1'b1;
      end
    end
  end

  // Engine
  logic engine_start;
  logic engine_busy;
  logic engine_commit;
  loop_ch_state_t engine_base;
  logic engine_storing;
  logic engine_ram_req;
  logic engine_ram_write;
  state_word_index_t engine_ram_word;
  state_word_t engine_ram_wdata;
  logic engine_ram_grant;
  state_word_t ram_rdata;
  logic engine_done;
  loop_ch_state_t engine_state;
  logic engine_align;
  logic engine_push;
  logic engine_push_sign;
  logic engine_lock_lost;
  logic init_use;

  assign engine_start = arb_r == A_LOAD && i_mbox_track[channel_r];
  assign init_use = init_pending_r[channel_r] && init_tag_r[channel_r] == i_mbox.tag;

  // Take the run and lock flags from flops and the rest of the state from the RAM
  always_comb begin
    engine_base = '0;
    engine_base.started = started_r[channel_r];
    engine_base.carrier_lock = carrier_lock_r[channel_r];
    engine_base.code_lock = code_lock_r[channel_r];
  end

  mrl_loop_engine u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (engine_start),
      .i_dump        (i_mbox),
      .i_state       (engine_base),
      .i_commit      (engine_commit),
      .i_profile     (i_cfg.profile[i_mbox.profile]),
      .i_init_use    (init_use),
      .i_init_carrier(init_carrier_r[channel_r]),
      .i_init_code   (init_code_r[channel_r]),
      .i_cfg         (i_cfg),
      .o_busy        (engine_busy),
      .o_done        (engine_done),
      .o_state       (engine_state),
      .o_align       (engine_align),
      .o_push        (engine_push),
      .o_push_sign   (engine_push_sign),
      .o_lock_lost   (engine_lock_lost),
      .o_storing     (engine_storing),
      .o_ram_req     (engine_ram_req),
      .o_ram_write   (engine_ram_write),
      .o_ram_word    (engine_ram_word),
      .o_ram_wdata   (engine_ram_wdata),
      .i_ram_grant   (engine_ram_grant),
      .i_ram_rdata   (ram_rdata)
  );

  // Service sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arb_r <= A_IDLE;
      channel_r <= '0;
      next_start_r <= '0;
    end else begin
      case (arb_r)
        A_IDLE: begin
          if (pick_valid) begin
            channel_r <= pick;
            arb_r <= A_SELECT;
          end
        end
        A_SELECT: begin
          arb_r <= A_LOAD;
        end
        A_LOAD: begin
          if (i_mbox_track[channel_r]) begin
            next_start_r <= channel_r + 1'b1;
            arb_r <= A_SERVE;
          end else begin
            arb_r <= A_IDLE;
          end
        end
        default: begin
          if (!engine_busy) begin
            arb_r <= A_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_start) begin
      tag_r <= i_mbox.tag;
      sample_index_r <= i_mbox.sample_index;
    end
  end

  assign o_mbox_sel = channel_r;
  assign o_mbox_pop = engine_start;

  // The run tag is checked again at the commit because the channel can go idle mid-service.
  // Compare every channel's tag in parallel so the flag write enables see no 16-to-1 multiplexer.
  logic [NUM_CHANNELS-1:0] serving_r;
  logic [NUM_CHANNELS-1:0] commit_channel;
  logic commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serving_r <= '0;
    end else if (engine_start) begin
      serving_r <= NUM_CHANNELS'(1) << channel_r;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      commit_channel[c] = engine_done && serving_r[c] && i_ch_status[c].tag == tag_r
                        && !i_went_idle[c];
    end
  end

  assign commit = |commit_channel;
  assign engine_commit = commit;

  // Keep the run and lock flags and the starting rates
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!i_rst_n || i_went_idle[c]) begin
        started_r[c] <= 1'b0;
        carrier_lock_r[c] <= 1'b0;
        code_lock_r[c] <= 1'b0;
        init_pending_r[c] <= 1'b0;
      end else begin
        if (commit_channel[c]) begin
          started_r[c] <= 1'b1;
          carrier_lock_r[c] <= engine_state.carrier_lock;
          code_lock_r[c] <= engine_state.code_lock;
        end
        if (engine_start && channel_r == CHANNEL_W'(c) && init_use) begin
          init_pending_r[c] <= 1'b0;
        end
        if (i_init_valid && i_init.channel == CHANNEL_W'(c)) begin
          init_pending_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init_valid) begin
      init_tag_r[i_init.channel] <= i_init.tag;
      init_carrier_r[i_init.channel] <= i_init.carrier_step;
      init_code_r[i_init.channel] <= i_init.code_step;
    end
  end

  // Send updates and loss-of-lock pulses
  // The dump that decides bit sync sends its rate update and then, one cycle later, the alignment.
  logic upd_valid_r;
  logic align_next_r;
  logic [NUM_CHANNELS-1:0] lock_lost_r;
  ch_upd_t upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r  <= 1'b0;
      align_next_r <= 1'b0;
      lock_lost_r  <= '0;
    end else begin
      upd_valid_r  <= commit || align_next_r;
      align_next_r <= commit && engine_align;
      lock_lost_r  <= '0;
      if (commit && engine_lock_lost) begin
        lock_lost_r[channel_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      upd_r.kind <= UPD_RATES;
      upd_r.channel <= channel_r;
      upd_r.tag <= tag_r;
      upd_r.apply_index <= sample_index_r + SAMPLE_INDEX_W'(UPDATE_DELAY_SAMPLES);
      upd_r.code_step <= engine_state.code_step;
      upd_r.carrier_step <= engine_state.carrier_step;
      upd_r.ms_offset <= '0;
    end else if (align_next_r) begin
      upd_r.kind <= UPD_ALIGN;
      upd_r.ms_offset <= engine_state.lead_bin;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_lock_lost = lock_lost_r;
  assign o_upd = upd_r;

  // Data-bit FIFO
  data_bit_t push_bit;
  assign push_bit.channel = channel_r;
  assign push_bit.sign = engine_push_sign;
  assign push_bit.end_index = sample_index_r;

  mrl_loop_bit_fifo u_bit_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (commit && engine_push),
      .i_bit     (push_bit),
      .i_pop     (i_bit_pop),
      .i_flush   (i_bit_flush),
      .o_valid   (o_bit_valid),
      .o_bit     (o_bit),
      .o_level   (o_bit_level),
      .o_overflow(o_bit_overflow)
  );

  // Share the state RAM, status reads first
  logic stat_read;
  logic ram_enable;
  logic ram_write;
  logic [STATE_RAM_ADDR_W-1:0] ram_address;

  assign stat_read = i_stat_req.valid && i_stat_req.item != STAT_RESERVED;
  assign engine_ram_grant = engine_ram_req && !stat_read;
  assign ram_enable = stat_read || engine_ram_req;
  assign ram_write = !stat_read && engine_ram_write;
  assign ram_address = stat_read ? {i_stat_req.channel, STATE_WORD_INDEX_W'(i_stat_req.item)}
                                 : {channel_r, engine_ram_word};

  mrl_ram_1p #(
      .DEPTH(STATE_RAM_DEPTH),
      .WIDTH(STATE_WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (ram_write),
      .i_addr (ram_address),
      .i_wdata(engine_ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Drive the lock flags
  assign o_code_lock = code_lock_r;
  assign o_carrier_lock = carrier_lock_r;

  // Answer a status read in the next cycle and hold it until the next request.
  // During a write-back the RAM still holds words of the old state, so a read of the channel
  // being written takes its word from the engine instead.
  state_image_t engine_image;
  logic stat_answer_r;
  loop_stat_item_e stat_item_r;
  logic stat_started_r;
  logic stat_carrier_lock_r;
  logic stat_code_lock_r;
  logic stat_bypass_r;
  state_word_t stat_bypass_word_r;
  state_word_t stat_word;
  logic [31:0] stat_value;
  logic [31:0] stat_hold_r;

  assign engine_image = pack_state(engine_state);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_answer_r <= 1'b0;
      stat_hold_r   <= '0;
    end else begin
      stat_answer_r <= i_stat_req.valid;
      if (stat_answer_r) begin
        stat_hold_r <= stat_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stat_req.valid) begin
      stat_item_r <= i_stat_req.item;
      stat_started_r <= started_r[i_stat_req.channel];
      stat_carrier_lock_r <= carrier_lock_r[i_stat_req.channel];
      stat_code_lock_r <= code_lock_r[i_stat_req.channel];
      stat_bypass_r <= engine_storing && channel_r == i_stat_req.channel;
      stat_bypass_word_r <= engine_image[i_stat_req.item];
    end
  end

  assign stat_word = stat_bypass_r ? stat_bypass_word_r : ram_rdata;
  assign stat_value = stat_started_r ? status_value(
      stat_item_r, stat_word, stat_carrier_lock_r, stat_code_lock_r
  ) : '0;
  assign o_stat = stat_answer_r ? stat_value : stat_hold_r;

`ifndef SYNTHESIS
  // Channel went idle during the service
  logic idle_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || engine_start) begin
      idle_seen_r <= 1'b0;
    end else if (arb_r == A_SERVE && i_went_idle[channel_r]) begin
      idle_seen_r <= 1'b1;
    end
  end

  // Interface checks
  a_pop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mbox_pop |-> i_mbox_track[o_mbox_sel]);
  a_pop_track_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mbox_pop |-> i_mbox.mode == MODE_TRACK);
  a_one_in_service :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_start |-> !engine_busy);
  a_ram_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_read |-> !engine_ram_grant);
  a_store_single_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_storing |-> arb_r == A_SERVE);
  a_no_write_after_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_seen_r |-> !commit);
`endif

endmodule
