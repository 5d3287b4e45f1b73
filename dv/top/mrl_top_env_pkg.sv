// Top-level bench environment

package mrl_top_env_pkg;
  import mrl_pkg::*;
  import mrl_signal_pkg::*;
  import mrl_model_pkg::*;
  import mrl_apb_pkg::*;
  import mrl_reg_pkg::*;
  import mrl_cover_pkg::*;

  typedef struct {
    bit [63:0] index;
    longint stamp;
    bb_sample_t bb;
  } sample_t;

  typedef struct {
    int unsigned sequence_count;
    int unsigned dropped;
    longint stamp;
  } epoch_header_t;

  typedef struct {
    bit [63:0] index;
    longint due;
  } visit_due_t;

  typedef struct {
    sample_format_e format;
    bit [31:0] if_step;
    longint from_cycle;
  } fe_change_t;

  class mrl_top_env;
    virtual mrl_top_if pins;
    mrl_apb_driver apb;
    mrl_reg_layer regs;
    mrl_rng rng;
    mrl_rf_model rf;
    mrl_fe_model fe;
    mrl_corr_model corr;
    mrl_time_model timing;

    string test_name;
    int errors;
    longint checks;
    longint origin;
    bit in_reset;

    // Sample stream
    bit stream_on;
    int strobe_gap;
    bit any_accepted;
    longint last_accept;
    longint last_strobe;
    bit [63:0] next_index;
    sample_t in_flight[$];
    longint stamp_of[bit [63:0]];
    fe_change_t fe_changes[$];
    int overruns;
    longint last_overrun;

    // Visit check
    bit [NUM_CHANNELS-1:0] seen_at[bit [63:0]];
    visit_due_t visit_due[$];
    longint visits_checked;
    int visit_errors;
    bit check_visits;

    // Epochs and dumps
    epoch_header_t headers[bit [63:0]];
    bit [63:0] taken[$];
    longint records_checked;
    longint dumps_checked;
    int last_pop_channel;
    longint last_pop_cycle;
    longint updates_taken;
    longint aligns_taken;
    longint rate_changes;
    mrl_monitor_pkg::update_event_t update_log[$];
    int dump_errors;
    bit check_dumps;
    bit keep_popped;
    mrl_monitor_pkg::mailbox_event_t popped[$];
    longint straddles;

    // PPS and events
    bit check_pps;
    bit last_pps;
    longint pps_edges_seen;
    longint pps_rise_cycles[$];
    bit event_level;
    bit last_event_level;
    bit prev_penable;
    ch_cmd_t expected_commands[$];
    command_t staged;
    longint commands_checked;
    longint epoch_fall_cycle;
    bit [63:0] next_before_fall;

    // Cover point state
    longint epoch_strobes[$];
    longint flush_waits_until;
    int refused_issue_channel;
    longint pps_commit_cycle;

    function new(virtual mrl_top_if top_pins, virtual mrl_apb_if apb_pins, bit [63:0] seed);
      pins = top_pins;
      apb = new(apb_pins);
      regs = new(apb);
      rng = new(seed);
      rf = new(seed ^ 64'h5A5A_0000_1234_0001);
      fe = new();
      corr = new();
      timing = new();
      errors = 0;
      checks = 0;
      origin = 0;
      in_reset = 1;
      stream_on = 0;
      strobe_gap = FRAME_CYCLES;
      check_visits = 1;
      check_dumps = 1;
      check_pps = 1;
      reset_models();
    endfunction

    function longint now();
      return bench_cycle - origin;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("[%0d] error: %s", now(), message);
    endfunction

    function void expect_equal(string what, longint seen, longint expected);
      checks++;
      if (seen != expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    endfunction

    function void reset_models();
      fe.reset();
      corr.reset();
      timing.reset();
      any_accepted = 0;
      last_accept = 0;
      last_strobe = -100;
      next_index = 0;
      in_flight.delete();
      stamp_of.delete();
      fe_changes.delete();
      seen_at.delete();
      visit_due.delete();
      headers.delete();
      taken.delete();
      mrl_monitor_pkg::visits.delete();
      mrl_monitor_pkg::updates.delete();
      mrl_monitor_pkg::mailbox_pops.delete();
      mrl_monitor_pkg::commands.delete();
      expected_commands.delete();
      staged = '{op: CMD_NONE, mode: MODE_IDLE, spacing: SPACING_HALF, code_step: CODE_STEP_NOMINAL, default: 0};
      mrl_monitor_pkg::locks_at.delete();
      mrl_init_monitor_pkg::inits.delete();
      update_log.delete();
      pps_rise_cycles.delete();
      pps_edges_seen = 0;
      epoch_fall_cycle = -1;
      next_before_fall = 0;
      corr.dumps.delete();
      popped.delete();
      last_pps = 0;
      last_event_level = 0;
      prev_penable = 0;
      overruns = 0;
      epoch_strobes.delete();
      flush_waits_until = -1;
      refused_issue_channel = -1;
      pps_commit_cycle = -100;
    endfunction

    // Hold reset for some cycles and release it on a falling edge
    task reset_dut(int cycles);
      @(negedge pins.clk);
      pins.rst_n = 0;
      in_reset = 1;
      repeat (cycles) @(negedge pins.clk);
      pins.rst_n = 1;
      origin = bench_cycle + 1;
      reset_models();
      in_reset = 0;
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(negedge pins.clk);
    endtask

    // Samples accepted in cycles up to w - 2, which is the apply sample of an access in cycle w
    function bit [63:0] apply_index(longint w);
      bit [63:0] n;
      n = next_index;
      while (n > 0 && stamp_of.exists(n - 1) && stamp_of[n - 1] >= w - 1) n--;
      return n;
    endfunction

    // Take one cycle of stimulus and checks, half a clock after the falling edge
    task run();
      forever begin
        @(negedge pins.clk);
        #2;
        if (!in_reset && now() >= 0) cycle_step(now());
        else pins.sample_valid = 0;
      end
    endtask

    function void cycle_step(longint u);
      // Take the events of this cycle first
      step_events(u);

      // Take baseband strobes due in this cycle
      while (in_flight.size() > 0 && in_flight[0].stamp + 2 <= u) begin
        sample_t sample_value;
        sample_value = in_flight.pop_front();
        step_sample(sample_value);
      end

      // Check the APB response rules in every cycle
      if (apb.vif.pslverr && !apb.vif.pready) fail("o_pslverr without o_pready");
      if (!(apb.vif.psel && apb.vif.penable && !apb.vif.pwrite) && apb.vif.prdata !== 32'h0)
        fail($sformatf("o_prdata 0x%08h outside a read access", apb.vif.prdata));
      if (apb.vif.pready && !(apb.vif.psel && apb.vif.penable) && apb.vif.pslverr)
        fail("o_pslverr outside an access phase");

      cover_access(u);

      // Count measurement pops of this cycle after the epochs that fell in it
      if (apb.vif.psel && apb.vif.penable && !prev_penable && !apb.vif.pwrite &&
          apb.vif.paddr == regs.address("MEAS_DATA") && timing.fifo_words > 0)
        timing.fifo_words--;
      prev_penable = apb.vif.psel && apb.vif.penable;

      // Check visits and dumps against the model
      drain_visits(u);
      drain_updates();
      drain_commands();
      if (check_dumps) drain_dumps();

      // Check the PPS level and edges
      step_pps(u);

      // Drive the next strobe
      drive_strobe(u);
    endfunction

    function void step_events(longint u);
      int unsigned dropped_before;
      dropped_before = timing.events_dropped;
      pins.event_in = event_level;
      if (event_level && !last_event_level && !timing.event_at(u)) hit(EVENT_MERGE);
      last_event_level = event_level;
      timing.flush_entry_due(u);
      if (timing.events_dropped != dropped_before) hit(EVENT_FIFO_OVERFLOW);
    endfunction

    // Cover the register accesses of the test plan at the pins
    function void cover_access(longint u);
      bit [31:0] data;
      int op;
      if (refused_issue_channel >= 0) begin
        if (mrl_monitor_pkg::cmd_busy_now[refused_issue_channel] ||
            mrl_monitor_pkg::cmd_busy_before[refused_issue_channel])
          hit(BUSY_SLOT_REFUSAL);
        refused_issue_channel = -1;
      end
      if (!(apb.vif.psel && apb.vif.penable)) return;

      // Take a pop in its first access cycle
      if (!prev_penable && !apb.vif.pwrite && apb.vif.paddr == regs.address("MEAS_DATA") &&
          u <= flush_waits_until)
        hit(POP_WHILE_FLUSH_WAITS);
      if (!apb.vif.pready || !apb.vif.pwrite) return;
      data = apb.vif.pwdata;

      // Place a flush against the copy windows b + 6 to b + 91 of the taken epochs
      if (apb.vif.paddr == regs.address("MEAS_CONTROL") && regs.get_field("MEAS_CONTROL_FLUSH", data) &&
          !apb.vif.pslverr) begin
        bit copying;
        copying = 0;
        foreach (epoch_strobes[k]) begin
          if (u >= epoch_strobes[k] + 6 && u <= epoch_strobes[k] + 91) begin
            copying = 1;
            flush_waits_until = epoch_strobes[k] + 91;
          end
          if (u - epoch_strobes[k] >= 3 && u - epoch_strobes[k] <= 6) hit(FLUSH_NEAR_STROBE);
        end
        hit(copying ? FLUSH_DURING_COPY : FLUSH_BETWEEN_RECORDS);
      end

      // Judge a refused command against its slot in the next cycle, once the probe has seen it
      op = int'(regs.get_field("CMD_ISSUE_OP", data));
      if (apb.vif.paddr == regs.address("CMD_ISSUE") && apb.vif.pslverr &&
          op inside {int'(CMD_START), int'(CMD_RATES), int'(CMD_PROFILE), int'(CMD_SPACING)})
        refused_issue_channel = int'(regs.get_field("CMD_ISSUE_CHANNEL", data));
    endfunction

    // Judge a PPS period or offset commit with the model and cover its outcome
    function bit judge_commit(bit is_offset, longint value, longint w);
      longint change;
      bit [79:0] horizon;
      bit enabled, in_time, still_ahead, refused;
      change = is_offset ? value : value - timing.pps_period;
      horizon = 80'(w + timing.pps_guard) << 16;
      enabled = timing.pps_enable;
      in_time = timing.target > horizon;
      still_ahead = $signed(81'(timing.target) + 81'(change)) > $signed({1'b0, horizon});
      foreach (timing.edges[k])
        if (timing.edges[k].edge_cycle >= w - 1 && timing.edges[k].edge_cycle <= w + 1)
          hit(PPS_COMMIT_AROUND_EDGE);
      pps_commit_cycle = w;
      refused = timing.commit(is_offset, value, w);
      if (enabled && refused && is_offset) hit(PPS_OFFSET_REFUSED);
      if (enabled && !refused && !in_time) hit(PPS_COMMIT_DEFERRED);
      if (enabled && !refused && in_time && !still_ahead) hit(PPS_COMMIT_TARGET_PAST);
      return refused;
    endfunction

    function void step_sample(sample_t sample_value);
      epoch_outcome_e outcome;
      bit both, close, exact;
      epoch_header_t header;
      header.sequence_count = timing.sequence_count;
      header.dropped = timing.dropped;
      header.stamp = sample_value.stamp;
      if (timing.periodic && sample_value.index == timing.next_periodic) begin
        epoch_fall_cycle = sample_value.stamp + 2;
        next_before_fall = timing.next_periodic;
      end
      both = timing.periodic && sample_value.index == timing.next_periodic && timing.oneshot &&
             sample_value.index == timing.oneshot_index;
      close = timing.have_taken && sample_value.index - timing.last_taken < mrl_time_model::MIN_SPACING;
      exact = timing.have_taken && sample_value.index - timing.last_taken == mrl_time_model::MIN_SPACING;
      outcome = timing.epoch_at(sample_value.index);
      if (both) hit(EPOCHS_ON_ONE_SAMPLE);
      if (outcome == EPOCH_TAKEN && exact) hit(EPOCH_AT_32);
      if (outcome == EPOCH_DROPPED) hit(close ? EPOCH_BELOW_32 : FIFO_ROOM_RULE);
      if (outcome == EPOCH_TAKEN) begin
        epoch_strobes.push_back(sample_value.stamp + 2);
        if (epoch_strobes.size() > 4) void'(epoch_strobes.pop_front());
        corr.request_epoch(sample_value.index);
        headers[sample_value.index] = header;
        taken.push_back(sample_value.index);
      end
      corr.process(sample_value.index, sample_value.bb);
      if (sample_value.index >= 64'd20000 && !headers.exists(sample_value.index - 64'd20000))
        mrl_monitor_pkg::locks_at.delete(sample_value.index - 64'd20000);
      seen_at[sample_value.index] = 0;
      visit_due.push_back('{index: sample_value.index, due: sample_value.stamp + 2 + 4 * FRAME_CYCLES});
    endfunction

    function void drain_visits(longint u);
      while (mrl_monitor_pkg::visits.size() > 0) begin
        mrl_monitor_pkg::visit_t visit;
        visit = mrl_monitor_pkg::visits.pop_front();
        visits_checked++;
        if (!check_visits) continue;
        if (!corr.running_at.exists(visit.index)) begin
          visit_errors++;
          fail($sformatf("visit of channel %0d at sample %0d, which the model has not processed",
                         visit.channel, visit.index));
          continue;
        end
        if (!corr.running_at[visit.index][visit.channel]) begin
          visit_errors++;
          fail($sformatf("channel %0d visited at sample %0d while not running", visit.channel,
                         visit.index));
        end
        if (seen_at[visit.index][visit.channel]) begin
          visit_errors++;
          fail($sformatf("channel %0d visited twice at sample %0d", visit.channel, visit.index));
        end
        seen_at[visit.index][visit.channel] = 1;
      end

      // Every running channel must have seen its sample by the due cycle
      while (visit_due.size() > 0 && visit_due[0].due <= u) begin
        bit [63:0] index;
        index = visit_due.pop_front().index;
        if (check_visits && seen_at[index] != corr.running_at[index]) begin
          visit_errors++;
          fail($sformatf("sample %0d: channels visited %04h, running %04h", index, seen_at[index],
                         corr.running_at[index]));
        end
        seen_at.delete(index);
        corr.running_at.delete(index);
      end
    endfunction

    // Compare each command at the correlator port with the one issued through the registers
    function void drain_commands();
      while (mrl_monitor_pkg::commands.size() > 0) begin
        ch_cmd_t seen;
        seen = mrl_monitor_pkg::commands.pop_front().command;
        commands_checked++;
        if (expected_commands.size() == 0) begin
          fail($sformatf("command %s to channel %0d at the correlator without an issue", seen.op.name(),
                         seen.channel));
          continue;
        end
        if (seen != expected_commands[0])
          fail($sformatf("command at the correlator: seen %p, expected %p", seen, expected_commands[0]));
        void'(expected_commands.pop_front());
      end
    endfunction

    // Hand loop updates seen at the correlator port to the channel model
    function void drain_updates();
      while (mrl_monitor_pkg::updates.size() > 0) begin
        mrl_monitor_pkg::update_event_t item;
        item = mrl_monitor_pkg::updates.pop_front();
        update_log.push_back(item);
        if (item.update.kind != UPD_ALIGN &&
            (item.update.code_step != corr.channels[item.update.channel].code_step ||
             item.update.carrier_step != corr.channels[item.update.channel].carrier_step))
          rate_changes++;
        if (corr.channels[item.update.channel].offer_update(item.update)) begin
          updates_taken++;
          if (item.update.kind == UPD_ALIGN) aligns_taken++;
        end
      end
    endfunction

    static function string dump_text(dump_t dump);
      return $sformatf("{mode %0d profile %0d length %0d spacing %0d synced %0d ms %0d bit %0d sums %0d %0d %0d %0d %0d %0d}",
                       dump.mode, dump.profile, dump.length_ms, dump.spacing, dump.bit_synced, dump.ms_in_bit,
                       dump.bit_count, dump.ie, dump.qe, dump.ip, dump.qp, dump.il, dump.ql);
    endfunction

    // Compare each mailbox pop with the model dump of the same channel and sample
    function void drain_dumps();
      corr.keep_dumps = 1;
      while (mrl_monitor_pkg::mailbox_pops.size() > 0) begin
        mrl_monitor_pkg::mailbox_event_t item;
        int found;
        item = mrl_monitor_pkg::mailbox_pops.pop_front();
        last_pop_channel = item.channel;
        last_pop_cycle = item.cycle - origin;
        if (keep_popped) popped.push_back(item);

        // Check that no dump made after bit sync straddles a bit edge
        checks++;
        if (item.dump.bit_synced && int'(item.dump.ms_in_bit) + int'(item.dump.length_ms) > MS_PER_BIT) begin
          straddles++;
          fail($sformatf("dump of channel %0d at sample %0d straddles a bit edge: %s", item.channel,
                         item.dump.sample_index, dump_text(item.dump)));
        end
        found = -1;
        foreach (corr.dumps[k]) begin
          if (corr.dumps[k].dump.sample_index == item.dump.sample_index &&
              corr.dumps[k].dump.tag == item.dump.tag &&
              corr.dumps[k].channel == item.channel) begin
            found = k;
            break;
          end
        end
        dumps_checked++;
        if (found < 0) begin
          dump_errors++;
          fail($sformatf("dump of channel %0d at sample %0d (tag %0d) not in the model", item.channel,
                         item.dump.sample_index, item.dump.tag));
          continue;
        end
        if (corr.dumps[found].dump != item.dump) begin
          dump_errors++;
          fail($sformatf("dump of channel %0d at sample %0d: seen %s, expected %s", item.channel,
                         item.dump.sample_index, dump_text(item.dump), dump_text(corr.dumps[found].dump)));
        end
        corr.dumps.delete(found);
      end

      // A track dump of a run still going must be served within 4,000 samples
      while (corr.dumps.size() > 0 && next_index > 64'd4000 &&
             corr.dumps[0].dump.sample_index < next_index - 64'd4000) begin
        channel_dump_t stale;
        stale = corr.dumps.pop_front();
        if (stale.dump.mode == MODE_TRACK && corr.channels[stale.channel].tag == stale.dump.tag) begin
          dump_errors++;
          fail($sformatf("dump of channel %0d at sample %0d was never taken from the mailbox", stale.channel,
                         stale.dump.sample_index));
        end
      end
    endfunction

    function void step_pps(longint u);
      bit edge_now;
      bit level;
      edge_now = timing.pps_cycle(u);
      level = pins.pps;
      if (check_pps) begin
        if (level !== timing.pps_level(u))
          fail($sformatf("o_pps is %b in cycle %0d, model %b", level, u, timing.pps_level(u)));
        if (edge_now && (last_pps || !level)) fail($sformatf("no PPS edge in cycle %0d", u));
      end
      if (edge_now && u == pps_commit_cycle + 1) hit(PPS_COMMIT_AROUND_EDGE);
      if (level && !last_pps) begin
        pps_edges_seen++;
        pps_rise_cycles.push_back(u);
      end
      last_pps = level;
    endfunction

    function void drive_strobe(longint u);
      bit [1:0] raw_i, raw_q;
      bit strobe, accepted;
      strobe = stream_on && (u - last_strobe >= strobe_gap);
      pins.sample_valid = strobe;
      if (!strobe) return;
      rf.next(raw_i, raw_q);
      pins.sample_i = raw_i;
      pins.sample_q = raw_q;
      last_strobe = u;
      accepted = !any_accepted || (u - last_accept >= FRAME_CYCLES);
      if (!accepted) begin
        overruns++;
        last_overrun = u;
        return;
      end
      any_accepted = 1;
      last_accept = u;

      // Take a front end change that completed before this cycle
      while (fe_changes.size() > 0 && fe_changes[0].from_cycle <= u) begin
        fe.format = fe_changes[0].format;
        fe.if_step = fe_changes[0].if_step;
        void'(fe_changes.pop_front());
      end
      in_flight.push_back('{index: next_index, stamp: u, bb: fe.mix(raw_i, raw_q)});
      stamp_of[next_index] = u;
      if (next_index >= 64'd4096) stamp_of.delete(next_index - 64'd4096);
      next_index++;
    endfunction

    // Write a register and check PSLVERR against the expectation
    task write_expect(string name, bit [31:0] data, bit refuse, string what = "");
      bit error;
      regs.write(name, data, error);
      checks++;
      if (error !== refuse)
        fail($sformatf("write %s 0x%08h %s: PSLVERR %b, expected %b", name, data, what, error, refuse));
    endtask

    task read_expect(string name, bit [31:0] expected, string what = "");
      bit [31:0] data;
      bit error;
      regs.read(name, data, error);
      checks++;
      if (error || data !== expected)
        fail($sformatf("read %s %s: 0x%08h (PSLVERR %b), expected 0x%08h", name, what, data, error,
                       expected));
    endtask

    task read_reg(string name, output bit [31:0] data);
      bit error;
      regs.read(name, data, error);
      if (error) fail($sformatf("read %s refused", name));
    endtask

    task write_reg(string name, bit [31:0] data);
      bit error;
      regs.write(name, data, error);
      if (error) fail($sformatf("write %s 0x%08h refused", name, data));
    endtask

    // Configure the front end, each write holding from the strobe after it completes
    task set_front_end(sample_format_e format, bit [31:0] if_step);
      bit [31:0] old_step;
      old_step = fe_changes.size() > 0 ? fe_changes[$].if_step : fe.if_step;
      write_reg("FE_CONFIG", 32'(format));
      fe_changes.push_back('{format: format, if_step: old_step, from_cycle: last_access() + 1});
      write_reg("FE_IF_STEP", if_step);
      fe_changes.push_back('{format: format, if_step: if_step, from_cycle: last_access() + 1});
    endtask

    // Cycle in which the last APB access completed
    function longint last_access();
      return apb.last_end_cycle - origin;
    endfunction

    // Stage and issue one channel command; returns the apply sample
    task issue(int channel, command_t command, output bit refused, output bit [63:0] applied);
      bit error;
      bit [31:0] config_word;
      longint w;
      if (command.op == CMD_START) begin
        staged.g2_seed = command.g2_seed;
        staged.start_index = command.start_index;
        staged.code_phase = command.code_phase;
        staged.carrier_phase = command.carrier_phase;
        write_reg("CMD_SEED", 32'(command.g2_seed));
        write_reg("CMD_START_LO", command.start_index[31:0]);
        write_reg("CMD_START_HI", command.start_index[63:32]);
        write_reg("CMD_CODE_PHASE", command.code_phase);
        write_reg("CMD_CARRIER_PHASE", command.carrier_phase);
      end
      if (command.op inside {CMD_START, CMD_RATES}) begin
        staged.code_step = command.code_step;
        staged.carrier_step = command.carrier_step;
        write_reg("CMD_CODE_STEP", command.code_step);
        write_reg("CMD_CARRIER_STEP", command.carrier_step);
      end
      config_word = regs.put_field("CMD_CONFIG_MODE", 32'(command.mode)) |
                    regs.put_field("CMD_CONFIG_SPACING", 32'(command.spacing)) |
                    regs.put_field("CMD_CONFIG_PROFILE", 32'(command.profile));
      if (command.op != CMD_IDLE) begin
        staged.mode = command.mode;
        staged.spacing = command.spacing;
        staged.profile = command.profile;
        write_reg("CMD_CONFIG", config_word);
      end
      regs.write("CMD_ISSUE", regs.put_field("CMD_ISSUE_CHANNEL", channel) |
                 regs.put_field("CMD_ISSUE_OP", 32'(command.op)), error);
      w = last_access();
      refused = error;
      applied = apply_index(w);
      if (!error) begin
        corr.schedule(channel, command, applied);
        expected_commands.push_back(port_command(channel, command));
      end
    endtask

    // Command as the register block must send it from the staging registers
    function ch_cmd_t port_command(int channel, command_t command);
      ch_cmd_t value;
      value.op = command.op;
      value.channel = channel_t'(channel);
      value.mode = staged.mode;
      value.g2_seed = staged.g2_seed;
      value.start_index = staged.start_index;
      value.code_phase = staged.code_phase;
      value.code_step = staged.code_step;
      value.carrier_step = staged.carrier_step;
      value.carrier_phase = staged.carrier_phase;
      value.spacing = staged.spacing;
      value.profile = staged.profile;
      return value;
    endfunction

    // Read one record of 86 words
    task read_record(output bit [31:0] words[86]);
      bit error;
      foreach (words[k]) begin
        regs.read("MEAS_DATA", words[k], error);
        if (error) fail("MEAS_DATA refused");
      end
    endtask

    // Compare a record with the model
    function bit check_record(bit [31:0] words[86], bit [63:0] expected_index);
      bit [63:0] index;
      longint stamp;
      int base;
      meas_t expected;
      record_t record_value;
      bit [2*NUM_CHANNELS-1:0] locks;
      int errors_before;
      errors_before = errors;
      expect_equal("record VALID", regs.get_field("REC_HEADER_VALID", words[0]), 1);
      expect_equal("record WORDS", regs.get_field("REC_HEADER_WORDS", words[0]), 86);
      index = {words[3], words[2]};
      stamp = longint'({words[5], words[4]});
      expect_equal("record index", index, expected_index);
      if (!headers.exists(index) || !corr.records.exists(index)) begin
        fail($sformatf("record of sample %0d was not taken in the model", index));
        return 0;
      end
      expect_equal($sformatf("record %0d SEQUENCE", index), regs.get_field("REC_HEADER_SEQUENCE", words[0]),
                   headers[index].sequence_count & 16'hFFFF);
      expect_equal($sformatf("record %0d DROPPED", index), words[1], headers[index].dropped);
      expect_equal($sformatf("record %0d STAMP", index), stamp, headers[index].stamp);
      record_value = corr.records[index];
      locks = mrl_monitor_pkg::locks_at.exists(index) ? mrl_monitor_pkg::locks_at[index] : '0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        base = 6 + 5 * ch;
        expected = record_value[ch];
        expect_equal($sformatf("record %0d ch %0d CHIP", index, ch),
                     regs.get_field("REC_CH_STATE_CHIP", words[base]), expected.chip);
        expect_equal($sformatf("record %0d ch %0d MS_IN_BIT", index, ch),
                     regs.get_field("REC_CH_STATE_MS_IN_BIT", words[base]), expected.ms_in_bit);
        expect_equal($sformatf("record %0d ch %0d BIT_SYNCED", index, ch),
                     regs.get_field("REC_CH_STATE_BIT_SYNCED", words[base]), expected.bit_synced);
        expect_equal($sformatf("record %0d ch %0d MODE", index, ch),
                     regs.get_field("REC_CH_STATE_MODE", words[base]), expected.mode);
        expect_equal($sformatf("record %0d ch %0d TAG", index, ch),
                     regs.get_field("REC_CH_STATE_TAG", words[base]), expected.tag);
        expect_equal($sformatf("record %0d ch %0d CODE_LOCK", index, ch),
                     regs.get_field("REC_CH_STATE_CODE_LOCK", words[base]),
                     expected.mode == MODE_IDLE ? 0 : locks[ch]);
        expect_equal($sformatf("record %0d ch %0d CARRIER_LOCK", index, ch),
                     regs.get_field("REC_CH_STATE_CARRIER_LOCK", words[base]),
                     expected.mode == MODE_IDLE ? 0 : locks[NUM_CHANNELS + ch]);
        expect_equal($sformatf("record %0d ch %0d BIT_COUNT", index, ch), words[base + 1],
                     expected.bit_count);
        expect_equal($sformatf("record %0d ch %0d CODE_PHASE", index, ch), words[base + 2],
                     expected.code_phase);
        expect_equal($sformatf("record %0d ch %0d CARRIER_CYCLES", index, ch), words[base + 3],
                     expected.carrier_cycles);
        expect_equal($sformatf("record %0d ch %0d CARRIER_PHASE", index, ch), words[base + 4],
                     expected.carrier_phase);
      end
      records_checked++;
      corr.records.delete(index);
      return errors == errors_before;
    endfunction

    // Random start command for one channel
    function command_t random_start(bit [63:0] start_index, int prn);
      command_t command;
      int doppler;
      command.op = CMD_START;
      command.mode = MODE_TRACK;
      command.g2_seed = g2_seed(5'(prn - 1));
      command.start_index = start_index;
      command.code_phase = rng.next32();
      doppler = rng.range(-5000, 5000);
      command.carrier_step = 32'($rtoi(real'(doppler) * 4294967296.0 / SAMPLE_RATE_HZ));
      command.code_step = 32'(longint'(CODE_STEP_NOMINAL) + longint'($rtoi(real'(doppler) / 1540.0 * 268435456.0 / 1.023e6)));
      command.carrier_phase = rng.next32();
      command.spacing = spacing_e'(rng.below(3));
      command.profile = 2'(rng.below(4));
      return command;
    endfunction

    // Start command aligned with a generated satellite, first chip on the start sample
    function command_t matched_start(bit [63:0] earliest, mrl_satellite satellite);
      command_t command;
      real rate, chips, offset;
      longint periods;
      bit [63:0] start;
      rate = (CHIP_RATE_HZ + satellite.doppler_hz / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
      chips = satellite.chips_at(longint'(earliest));
      periods = longint'($floor(chips / real'(CODE_LENGTH))) + 1;
      start = 64'($ceil((real'(periods) * real'(CODE_LENGTH) - satellite.code_phase_chips) / rate));
      offset = satellite.chips_at(longint'(start)) - real'(periods) * real'(CODE_LENGTH);
      command = random_start(start, satellite.prn);
      command.code_phase = 32'($rtoi(offset * 4294967296.0));
      command.carrier_step = 32'($rtoi(satellite.doppler_hz * 4294967296.0 / SAMPLE_RATE_HZ));
      command.code_step = 32'($rtoi(rate * 4294967296.0));
      return command;
    endfunction

    // Print the outcome line of a test
    function void finish_test();
      if (mrl_monitor_pkg::bound_monitors == 0) fail("the correlator probe is not bound");
      if (regs.missing.size() > 0) fail($sformatf("%0d header names missing", regs.missing.size()));
      if (errors == 0) $display("PASS top.%s", test_name);
      else $display("FAIL top.%s: %0d errors in %0d checks", test_name, errors, checks);
    endfunction
  endclass

endpackage
