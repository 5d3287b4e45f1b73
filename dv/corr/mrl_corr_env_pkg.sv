// Correlator bench environment

package mrl_corr_env_pkg;

  import mrl_pkg::*;
  import mrl_corr_model_pkg::*;

  typedef struct {
    longint  send_cycle;
    bit      from_ffe;
    ch_upd_t update;
  } scheduled_update_t;

  class corr_env;
    virtual mrl_corr_if        vif;
    int                        num_channels;
    int                        num_lanes;
    string                     name;
    corr_channel_model         models            [];
    corr_random                rng;

    // Traffic settings
    bit                        random_commands;
    bit                        loop_updates;
    bit                        stale_updates;
    bit                        epochs;
    bit                        frame_jitter;
    bit                        fast_codes;
    int                        fast_per_mille;
    bit                        frames;
    int                        command_per_mille;
    int                        epoch_per_mille;
    bit                 [15:0] pop_stall;
    int                        dump_table        [4 ];
    int                        next_table        [4 ];
    bit                        table_pending;

    // Run state
    longint                    cycle_count;
    longint unsigned           next_index;
    longint unsigned           frame_index;
    int                        since_frame;
    int                        frame_gap;
    bit                        frame_last_cycle;
    bit                 [15:0] expect_went_idle;
    bit                 [15:0] expect_late_start;
    bit                 [15:0] running_last;
    int                        visits            [16];
    bit                 [15:0] code_lock;
    bit                 [15:0] carrier_lock;
    scheduled_update_t         scheduled         [$ ];
    ch_cmd_t                   directed          [$ ];
    ch_cmd_t                   directed_ffe      [$ ];
    ch_upd_t                   directed_updates  [$ ];

    // Latch reader
    int                        latch_phase;
    int                        latch_position;
    int                        latch_wait;
    ch_meas_t                  latch_expected    [16];

    // Sample source
    bit                        use_signal;
    int                        signal_i          [];
    longint unsigned           signal_start;

    // Results
    int                        errors;
    int                        dumps_checked;
    int                        records_checked;
    int                        epochs_taken;
    int                        visits_checked;
    dump_t                     observed          [16] [$];

    function new(virtual mrl_corr_if vif, int num_channels, int num_lanes, string name,
                 longint unsigned seed);
      this.vif = vif;
      this.num_channels = num_channels;
      this.num_lanes = num_lanes;
      this.name = name;
      rng = new(seed);
      models = new[num_channels];
      foreach (models[ch]) models[ch] = new(ch);
      random_commands = 0;
      loop_updates = 0;
      stale_updates = 0;
      epochs = 0;
      frame_jitter = 0;
      fast_codes = 1;
      fast_per_mille = 700;
      command_per_mille = 3;
      epoch_per_mille = 20;
      pop_stall = '0;
      dump_table = '{1, 2, 5, 20};
      use_signal = 0;
      table_pending = 0;
      frames = 1;
      clear_run();
      errors = 0;
    endfunction

    function void clear_run();
      cycle_count = 0;
      next_index = 0;
      frame_index = 0;
      since_frame = 5;
      frame_gap = 5;
      frame_last_cycle = 0;
      expect_went_idle = '0;
      expect_late_start = '0;
      running_last = '0;
      foreach (visits[ch]) visits[ch] = 0;
      code_lock = '0;
      carrier_lock = '0;
      scheduled.delete();
      directed.delete();
      directed_ffe.delete();
      directed_updates.delete();
      latch_phase = 0;
      latch_position = 0;
      latch_wait = 0;
      foreach (observed[ch]) observed[ch].delete();
      foreach (models[ch]) models[ch].reset();
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 20) $display("  %s error at cycle %0d: %s", name, cycle_count, message);
    endfunction

    function bit [15:0] active_mask();
      return 16'((32'd1 << num_channels) - 1);
    endfunction

    // Drive the idle value of every input
    task automatic drive_idle();
      vif.bb_valid = 1'b0;
      vif.epoch = 1'b0;
      vif.cmd_valid = 1'b0;
      vif.ffe_cmd_valid = 1'b0;
      vif.loop_upd_valid = 1'b0;
      vif.ffe_upd_valid = 1'b0;
      vif.loop_mbox_pop = 1'b0;
      vif.ffe_mbox_pop = 1'b0;
      vif.latch_release = 1'b0;
      vif.profile_dump_ms = {
        5'(dump_table[3]), 5'(dump_table[2]), 5'(dump_table[1]), 5'(dump_table[0])
      };
      vif.code_lock = code_lock;
      vif.carrier_lock = carrier_lock;
    endtask

    // Apply reset for a few cycles
    task automatic reset(int cycles);
      vif.rst_n = 1'b0;
      drive_idle();
      repeat (cycles) @(negedge vif.clk);
      clear_run();
      vif.rst_n = 1'b1;
    endtask

    function bit dumps_equal(dump_t actual, dump_t expected);
      return actual == expected;
    endfunction

    function string dump_text(dump_t value);
      return $sformatf(
          "tag %0d mode %0d prof %0d len %0d sp %0d sync %0d ms %0d bit %0d idx %0d sums %0d %0d %0d %0d %0d %0d",
          value.tag,
          value.mode,
          value.profile,
          value.length_ms,
          value.spacing,
          value.bit_synced,
          value.ms_in_bit,
          value.bit_count,
          value.sample_index,
          value.ie,
          value.qe,
          value.ip,
          value.qp,
          value.il,
          value.ql
      );
    endfunction

    // Check a popped dump against the model
    function void check_dump(int ch, dump_t actual);
      dump_t expected;
      if (models[ch].expected.size() == 0) begin
        error($sformatf("channel %0d dumped without a model dump: %s", ch, dump_text(actual)));
        return;
      end
      expected = models[ch].expected.pop_front();
      if (!dumps_equal(actual, expected)) begin
        error($sformatf(
              "channel %0d dump mismatch\n    got  %s\n    want %s",
              ch,
              dump_text(
                  actual
              ),
              dump_text(
                  expected
              )
              ));
      end
      dumps_checked++;
      observed[ch].push_back(actual);
      if (actual.bit_synced && int'(actual.ms_in_bit) + int'(actual.length_ms) > MS_PER_BIT) begin
        error($sformatf("channel %0d dump straddles a bit edge: %s", ch, dump_text(actual)));
      end

      // Answer like the loop engine or the handover unit
      if (loop_updates && rng.chance(500)) begin
        scheduled_update_t item;
        item.send_cycle = cycle_count + 1 + rng.below(300);
        item.from_ffe = actual.mode == MODE_ACQUIRE;
        item.update.channel = channel_t'(ch);
        item.update.tag = actual.tag;
        item.update.apply_index = actual.sample_index + UPDATE_DELAY_SAMPLES;
        item.update.code_step = code_step_value();
        item.update.carrier_step = rng.word();
        item.update.ms_offset = 5'(rng.below(32));
        if (actual.mode == MODE_ACQUIRE) begin
          item.update.kind = rng.chance(300) ? UPD_TRACK : UPD_RATES;
        end else begin
          item.update.kind = rng.chance(actual.bit_synced ? 50 : 400) ? UPD_ALIGN : UPD_RATES;
        end
        if (stale_updates && rng.chance(100)) item.update.tag = actual.tag - 1'b1;
        scheduled.push_back(item);
      end
    endfunction

    function logic [31:0] code_step_value();
      if (fast_codes && rng.chance(fast_per_mille)) return 32'h8000_0000 | (rng.word() >> 1);
      return CODE_STEP_NOMINAL + 32'(rng.below(1 << 19)) - 32'(1 << 18);
    endfunction

    function ch_cmd_t random_start(int ch);
      ch_cmd_t command = '0;
      command.op = CMD_START;
      command.channel = channel_t'(ch);
      command.mode = rng.chance(500) ? MODE_ACQUIRE : MODE_TRACK;
      command.g2_seed = g2_seed(5'(rng.below(32)));
      command.start_index = next_index + rng.below(40);
      if (next_index > 0 && rng.chance(50)) command.start_index = next_index - 1 - rng.below(3);
      command.code_phase = rng.word();
      command.code_step = code_step_value();
      command.carrier_step = rng.word();
      command.carrier_phase = rng.word();
      command.spacing = spacing_e'(rng.below(4));
      command.profile = 2'(rng.below(4));
      return command;
    endfunction

    function ch_cmd_t random_command(int ch);
      ch_cmd_t command;
      int choice;
      if (models[ch].mode == MODE_IDLE) return random_start(ch);
      command = random_start(ch);
      choice  = rng.below(100);
      if (choice < 4) command.op = CMD_IDLE;
      else if (choice < 8) command.op = CMD_START;
      else if (choice < 50) command.op = CMD_RATES;
      else if (choice < 75) command.op = CMD_PROFILE;
      else command.op = CMD_SPACING;
      return command;
    endfunction

    // One clock cycle of stimulus, model and checks
    task automatic step();
      bit             frame;
      bit             epoch;
      int             loop_channel;
      int             ffe_channel;
      int             sample_i;
      int             sample_q;
      ch_cmd_t        fw_command;
      ch_cmd_t        ffe_command;
      bit             fw_valid;
      bit             ffe_valid;
      ch_upd_t        loop_update;
      ch_upd_t        ffe_update;
      bit             loop_valid;
      bit             ffe_upd_valid;
      bit      [15:0] track_pending;
      bit      [15:0] acquire_pending;

      @(negedge vif.clk);
      cycle_count++;
      drive_idle();

      // Check the event pulses of the last frame start
      if ((vif.went_idle & active_mask()) != (frame_last_cycle ? expect_went_idle : 16'd0)) begin
        error($sformatf("went_idle %h", vif.went_idle));
      end
      if ((vif.late_start & active_mask()) != (frame_last_cycle ? expect_late_start : 16'd0)) begin
        error($sformatf("late_start %h", vif.late_start));
      end
      if (frame_last_cycle) begin
        for (int ch = 0; ch < num_channels; ch++) begin
          if (models[ch].went_idle && (vif.mbox_track[ch] || vif.mbox_acquire[ch])) begin
            error($sformatf("channel %0d mailbox still pending after idle", ch));
          end
        end
      end

      // Record lane visits
      for (int lane = 0; lane < num_lanes; lane++) begin
        if (vif.visit_valid[lane]) begin
          int ch = int'(vif.visit_channel[lane]);
          if (ch % num_lanes != lane) error($sformatf("channel %0d visited in lane %0d", ch, lane));
          if (vif.visit_index[lane] != frame_index) error("visit of a stale sample");
          if (ch < num_channels) visits[ch]++;
        end
      end

      // Compare the command slots
      for (int ch = 0; ch < num_channels; ch++) begin
        if (vif.cmd_busy[ch] != models[ch].cmd_valid) error($sformatf("cmd_busy %0d", ch));
      end

      // Pop one dump on each read port
      track_pending = vif.mbox_track & ~pop_stall;
      acquire_pending = vif.mbox_acquire & ~pop_stall;
      loop_channel = -1;
      ffe_channel = -1;
      for (int ch = num_channels - 1; ch >= 0; ch--) begin
        if (track_pending[ch]) loop_channel = ch;
        if (acquire_pending[ch]) ffe_channel = ch;
      end
      if (loop_channel >= 0) vif.loop_mbox_sel = channel_t'(loop_channel);
      if (ffe_channel >= 0) vif.ffe_mbox_sel = channel_t'(ffe_channel);
      if (latch_phase != 0) vif.latch_rd_channel = channel_t'(latch_position);
      #1;
      if (loop_channel >= 0) begin
        check_dump(loop_channel, vif.loop_mbox);
        vif.loop_mbox_pop = 1'b1;
      end
      if (ffe_channel >= 0) begin
        check_dump(ffe_channel, vif.ffe_mbox);
        vif.ffe_mbox_pop = 1'b1;
      end

      // Read the latch bank twice, then release it
      if (latch_phase == 0 && vif.latch_done) begin
        if (!vif.latch_busy) error("latch done without busy");
        latch_phase = 1;
        latch_position = 0;
      end else if (latch_phase == 1 || latch_phase == 3) begin
        if (!vif.latch_busy) error("latch bank released early");
        if (vif.latch_rd_data != latch_expected[latch_position]) begin
          error($sformatf(
                "channel %0d record mismatch\n    got  %p\n    want %p",
                latch_position,
                vif.latch_rd_data,
                latch_expected[latch_position]
                ));
        end
        records_checked++;
        latch_position++;
        if (latch_position == num_channels) begin
          latch_position = 0;
          latch_phase++;
          latch_wait = rng.below(30);
        end
      end else if (latch_phase == 2) begin
        if (latch_wait == 0) latch_phase = 3;
        else latch_wait--;
      end else if (latch_phase == 4) begin
        vif.latch_release = 1'b1;
        latch_phase = 0;
      end

      // Send scheduled updates, ffe first
      loop_valid = 0;
      ffe_upd_valid = 0;
      foreach (scheduled[i]) begin
        if (scheduled[i].send_cycle <= cycle_count) begin
          if (scheduled[i].from_ffe && !ffe_upd_valid) begin
            ffe_update = scheduled[i].update;
            ffe_upd_valid = 1;
            scheduled.delete(i);
            break;
          end
        end
      end
      foreach (scheduled[i]) begin
        if (scheduled[i].send_cycle <= cycle_count && !scheduled[i].from_ffe) begin
          loop_update = scheduled[i].update;
          loop_valid  = 1;
          scheduled.delete(i);
          break;
        end
      end
      if (!loop_valid && directed_updates.size() > 0) begin
        loop_update = directed_updates.pop_front();
        loop_valid  = 1;
      end
      if (ffe_upd_valid) begin
        models[ffe_update.channel].update_arrive(ffe_update);
        vif.ffe_upd_valid = 1'b1;
        vif.ffe_upd = ffe_update;
      end
      if (loop_valid && int'(loop_update.channel) < num_channels) begin
        if (!(ffe_upd_valid && ffe_update.channel == loop_update.channel)) begin
          models[loop_update.channel].update_arrive(loop_update);
        end
        vif.loop_upd_valid = 1'b1;
        vif.loop_upd = loop_update;
      end

      // Start a frame
      since_frame++;
      frame = frames && since_frame >= frame_gap;
      frame_last_cycle = frame;
      if (frame) begin
        since_frame = 0;
        frame_gap   = frame_jitter ? 5 + rng.below(3) : 5;

        // Check the previous frame
        for (int ch = 0; ch < num_channels; ch++) begin
          if (visits[ch] != int'(running_last[ch])) begin
            error($sformatf("channel %0d had %0d visits in sample %0d", ch, visits[ch], frame_index
                  ));
          end
          visits_checked++;
          visits[ch] = 0;
          if (vif.ch_status[ch] != models[ch].status()) begin
            error($sformatf(
                  "channel %0d status %p, model %p", ch, vif.ch_status[ch], models[ch].status()));
          end
        end

        // Change the dump lengths only between frames
        if (table_pending) begin
          dump_table = next_table;
          table_pending = 0;
          vif.profile_dump_ms = {
            5'(dump_table[3]), 5'(dump_table[2]), 5'(dump_table[1]), 5'(dump_table[0])
          };
        end
        if (rng.chance(20)) begin
          code_lock = 16'(rng.word());
          carrier_lock = 16'(rng.word());
          vif.code_lock = code_lock;
          vif.carrier_lock = carrier_lock;
        end
        if (use_signal && next_index >= signal_start
            && next_index - signal_start < longint'(signal_i.size())) begin
          sample_i = signal_i[next_index-signal_start];
          sample_q = 0;
        end else begin
          sample_i = int'(rng.below(15)) - 7;
          sample_q = int'(rng.below(15)) - 7;
        end
        epoch = epochs && !vif.latch_busy && latch_phase == 0 && rng.chance(epoch_per_mille);
        if (epoch) epochs_taken++;
        frame_index = next_index;
        next_index++;
        expect_went_idle  = '0;
        expect_late_start = '0;
        for (int ch = 0; ch < num_channels; ch++) begin
          models[ch].sample(frame_index, sample_i, sample_q, dump_table);
          expect_went_idle[ch] = models[ch].went_idle;
          expect_late_start[ch] = models[ch].late_start;
          running_last[ch] = models[ch].running;
          if (epoch) latch_expected[ch] = models[ch].record(code_lock[ch], carrier_lock[ch]);
        end
        vif.bb_valid = 1'b1;
        vif.bb_index = frame_index;
        vif.bb.i = 4'(sample_i);
        vif.bb.q = 4'(sample_q);
        vif.epoch = epoch;
      end

      // Issue commands
      fw_valid  = 0;
      ffe_valid = 0;
      if (directed.size() > 0) begin
        int ch;
        fw_command = directed[0];
        ch = int'(fw_command.channel);
        if (fw_command.op == CMD_IDLE || !models[ch].cmd_valid) begin
          void'(directed.pop_front());
          fw_valid = 1;
        end
      end else if (random_commands && rng.chance(command_per_mille)) begin
        int ch = rng.below(num_channels);
        fw_command = random_command(ch);
        fw_valid   = fw_command.op == CMD_IDLE || !models[ch].cmd_valid;
      end
      // Send directed handover commands in frame start cycles only
      if (frame && directed_ffe.size() > 0) begin
        ffe_command = directed_ffe.pop_front();
        ffe_valid   = 1;
      end else if (random_commands && rng.chance(command_per_mille)) begin
        int ch = rng.below(num_channels);
        ffe_command = random_command(ch);
        ffe_valid   = ffe_command.op == CMD_IDLE || !models[ch].cmd_valid;
        if (fw_valid && fw_command.channel == ffe_command.channel) ffe_valid = 0;
      end
      if (fw_valid) begin
        models[fw_command.channel].command_arrive(fw_command);
        vif.cmd_valid = 1'b1;
        vif.cmd = fw_command;
      end
      if (ffe_valid) begin
        models[ffe_command.channel].command_arrive(ffe_command);
        vif.ffe_cmd_valid = 1'b1;
        vif.ffe_cmd = ffe_command;
      end
    endtask

    task automatic run(int cycles);
      repeat (cycles) step();
    endtask

    function string feature_counts();
      int counts[8] = '{default: 0};
      foreach (models[ch]) begin
        counts[0] += models[ch].aligns;
        counts[1] += models[ch].edge_profiles;
        counts[2] += models[ch].spacing_changes;
        counts[3] += models[ch].late_starts;
        counts[4] += models[ch].track_switches;
        counts[5] += models[ch].long_dumps;
        counts[6] += models[ch].updates_taken;
        counts[7] += models[ch].updates_dropped;
      end
      return $sformatf(
          {
            "%0d alignments, %0d profile changes at a bit edge, %0d spacing changes, ",
            "%0d late starts, %0d track switches, %0d dumps over 1 ms, ",
            "%0d updates taken, %0d dropped"
          },
          counts[0],
          counts[1],
          counts[2],
          counts[3],
          counts[4],
          counts[5],
          counts[6],
          counts[7]
      );
    endfunction

    // Stop new traffic and let every dump land
    task automatic drain();
      bit saved_commands = random_commands;
      bit saved_updates = loop_updates;
      bit saved_epochs = epochs;
      random_commands = 0;
      loop_updates = 0;
      epochs = 0;
      while (latch_phase != 0 || directed.size() > 0) step();
      frames = 0;
      run(40);
      frames = 1;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (models[ch].expected.size() != 0) begin
          error($sformatf("channel %0d: %0d model dumps never seen", ch, models[ch].expected.size()
                ));
        end
      end
      random_commands = saved_commands;
      loop_updates = saved_updates;
      epochs = saved_epochs;
    endtask
  endclass

endpackage
