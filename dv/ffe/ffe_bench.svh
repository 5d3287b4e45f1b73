// Handover bench and channel model

// One handover as the bench expects it
class FfeRun;
  int channel;
  mrl_ffe_pkg::ffe_cfg_t cfg;
  mrl_acq_pkg::acq_result_t entry;
  FfeSignal signal;
  longint accept_cycle;
  sample_index_t request_index;
  ch_cmd_t expected_cmd;
  bit cmd_sent;
  longint cmd_cycle;
  run_tag_t tag;
  dump_t sums[$];
  bit judged;
  ffe_refine_t refined;
  longint fifth_cycle;
  bit update_sent;
  longint update_cycle;
  longint failed_due;
  bit ended;
  mrl_ffe_pkg::ffe_outcome_e outcome;
  real frequency_error;
  bit late_expected;
endclass

// Correlator channel as seen by the unit
class FfeChannel;
  ch_mode_e mode;
  run_tag_t tag;
  bit armed;
  bit running;
  ch_cmd_t run;
  bit slot_valid;
  ch_cmd_t slot;
  bit update_valid;
  ch_upd_t update;
  bit update_taken;
  ch_upd_t taken_update;
  bit mbox_pending;
  longint pending_since;
  dump_t mbox;
  dump_t pipeline[$];
  longint pipeline_cycle[$];
  int boundary;
  longint boundary_index;
  FfeSignal signal;
  bit went_idle;
  bit late_start;

  function new();
    clear();
  endfunction

  function void clear();
    mode = MODE_IDLE;
    tag = '0;
    armed = 0;
    running = 0;
    slot_valid = 0;
    update_valid = 0;
    update_taken = 0;
    mbox_pending = 0;
    pipeline.delete();
    pipeline_cycle.delete();
    signal = null;
    went_idle = 0;
    late_start = 0;
  endfunction

  function void stop();
    mode = MODE_IDLE;
    armed = 0;
    running = 0;
    update_valid = 0;
    mbox_pending = 0;
    pipeline.delete();
    pipeline_cycle.delete();
  endfunction

  // First sample after boundary j of the run, from the code NCO
  function longint boundary_sample(int j);
    longint unsigned numerator;
    numerator = longint'(j) * 1023 * (longint'(1) << 32) - longint'(run.code_phase);
    return longint'(run.start_index) - 1 + longint'((numerator + run.code_step - 1) / run.code_step);
  endfunction
endclass

class FfeBench;
  virtual ffe_if vif;
  FfeRandom random;
  FfeChannel channels[NUM_CHANNELS];
  FfeRun runs[NUM_CHANNELS];
  FfeRun finished[$];
  mrl_acq_pkg::acq_result_t results[PRN_COUNT];
  mrl_acq_pkg::acq_result_t result_reg;

  // Driven values
  bit reset_active;
  mrl_ffe_pkg::ffe_cfg_t cfg;
  bit attempt;
  bit strobes_enabled;
  int strobe_phase;
  ch_cmd_t firmware_queue[$];

  // Time
  longint cycle;
  sample_index_t index_base;
  sample_index_t next_sample;
  bit strobe_now;

  // Request results
  mrl_ffe_pkg::ffe_refusal_e last_refusal;
  bit last_accepted;
  longint release_cycle;

  int stale_commands = 0;
  bit channels_dirty = 1;
  int most_epoch_steps = 0;
  int last_served = NUM_CHANNELS - 1;
  bit pulses_set = 0;
  int errors;
  int attempts;
  int checks;
  string name;

  function new(virtual ffe_if bus);
    vif = bus;
    random = new(64'd1);
    foreach (channels[ch]) channels[ch] = new();
    foreach (results[prn]) results[prn] = '0;
    result_reg = '0;
    reset_active = 1;
    cfg = '0;
    cfg.min_lead = 16'd1024;
    attempt = 0;
    strobes_enabled = 1;
    strobe_phase = 0;
    cycle = 0;
    next_sample = '0;
    index_base = '0;
    errors = 0;
    checks = 0;
    release_cycle = -100;
    name = "ffe";
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $display("- error at cycle %0d: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // Drive and sample every cycle
  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #3;
      update();
    end
  endtask

  function void drive();
    vif.rst_n = !reset_active;
    vif.cfg = cfg;
    vif.request_attempt = attempt && !reset_active;
    strobe_now = !reset_active && strobes_enabled && (cycle % 5 == strobe_phase);
    vif.bb_valid = strobe_now;
    vif.bb_index = strobe_now ? next_sample : sample_index_t'(64'hDEAD_BEEF_0000_0000) + next_sample;
    vif.result = result_reg;
    if (!channels_dirty) return;
    channels_dirty = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      vif.cmd_busy[ch] = channels[ch].slot_valid;
      vif.ch_status[ch] = '{mode: channels[ch].mode, tag: channels[ch].tag, bit_synced: 1'b0,
                            profile: channels[ch].run.profile, spacing: channels[ch].run.spacing};
      vif.went_idle[ch] = channels[ch].went_idle;
      vif.late_start[ch] = channels[ch].late_start;
      vif.mbox_acquire[ch] = channels[ch].mbox_pending && channels[ch].mbox.mode == MODE_ACQUIRE;
      vif.mbox_table[ch] = channels[ch].mbox;
    end
  endfunction

  // Index of the first sample strobed after this cycle
  function sample_index_t request_index();
    return next_sample + (strobe_now ? 1 : 0);
  endfunction

  function void update();
    bit firmware_valid;
    ch_cmd_t firmware;

    // Hold everything in reset
    if (reset_active) begin
      check(!vif.cmd_valid && !vif.upd_valid && !vif.mbox_pop && !vif.done && !vif.failed
            && !vif.init_valid, "output pulse while in reset");
      foreach (channels[ch]) channels[ch].clear();
      channels_dirty = 1;
      last_served = NUM_CHANNELS - 1;
      foreach (runs[ch]) runs[ch] = null;
      next_sample = index_base;
      result_reg = results[vif.result_prn];
      cycle++;
      return;
    end

    check_request();
    check_commands();
    check_updates();
    check_pulses();
    if (pulses_set) begin
      foreach (channels[ch]) begin
        channels[ch].went_idle = 0;
        channels[ch].late_start = 0;
      end
      pulses_set = 0;
      channels_dirty = 1;
    end
    if (strobe_now) begin
      process_sample(next_sample);
      channels_dirty = 1;
      foreach (channels[ch]) if (channels[ch].went_idle || channels[ch].late_start) pulses_set = 1;
    end

    // Fill the command slots
    firmware_valid = firmware_queue.size() != 0;
    if (firmware_valid) firmware = firmware_queue.pop_front();
    if (firmware_valid || vif.cmd_valid || vif.upd_valid || vif.mbox_pop) channels_dirty = 1;
    if (vif.cmd_valid) take_command(vif.cmd, firmware_valid && firmware.channel == vif.cmd.channel
                                    && firmware.op != CMD_IDLE && vif.cmd.op != CMD_IDLE);
    if (firmware_valid && !(vif.cmd_valid && vif.cmd.channel == firmware.channel
                            && vif.cmd.op == CMD_IDLE && command_current(vif.cmd)))
      take_command(firmware, 0);

    // Serve the mailbox read port
    if (vif.mbox_pop) check_order(vif.mbox_sel);
    if (vif.mbox_pop) begin
      check(channels[vif.mbox_sel].mbox_pending, $sformatf("pop of empty mailbox %0d", vif.mbox_sel));
      check(channels[vif.mbox_sel].mbox.mode == MODE_ACQUIRE, "pop of a track-mode dump");
      channels[vif.mbox_sel].mbox_pending = 0;
    end
    deliver_dumps();

    if (strobe_now) next_sample++;
    result_reg = results[vif.result_prn];
    cycle++;
  endfunction

  // Serve mailboxes round-robin from the channel after the last one served
  function void check_order(channel_t served);
    for (int step = 1; step < NUM_CHANNELS; step++) begin
      int ch = (last_served + step) % NUM_CHANNELS;
      if (ch == served) break;
      if (channels[ch].mbox_pending && channels[ch].pending_since <= cycle - 3)
        error($sformatf("mailbox %0d served ahead of pending mailbox %0d (last served %0d)", served,
                        ch, last_served));
    end
    last_served = served;
  endfunction

  // The channel drops a command tagged with another run, judged after this sample's slot
  function bit command_current(ch_cmd_t cmd);
    return !cmd.tag_valid || cmd.tag == channels[cmd.channel].tag;
  endfunction

  function void take_command(ch_cmd_t cmd, bit lost);
    FfeChannel channel = channels[cmd.channel];
    if (lost) return;
    if (!command_current(cmd)) begin
      stale_commands++;
      return;
    end
    if (channel.slot_valid && cmd.op != CMD_IDLE && !strobe_now)
      error($sformatf("command to busy slot of channel %0d", cmd.channel));
    channel.slot_valid = 1;
    channel.slot = cmd;
  endfunction

  // Apply slots, updates and starts at one sample, then make the dumps
  function void process_sample(sample_index_t index);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      FfeChannel channel = channels[ch];
      if (channel.slot_valid) begin
        channel.slot_valid = 0;
        apply_command(ch, channel.slot, index);
      end
      if (channel.update_valid && channel.update.apply_index == index) begin
        channel.update_valid = 0;
        channel.mode = MODE_TRACK;
        channel.run.code_step = channel.update.code_step;
        channel.run.carrier_step = channel.update.carrier_step;
        channel.update_taken = 1;
        channel.taken_update = channel.update;
      end
      if (channel.armed && channel.run.start_index == index) begin
        channel.armed = 0;
        channel.running = 1;
        channel.boundary = 1;
        channel.boundary_index = channel.boundary_sample(1);
      end
      if (channel.running && channel.mode == MODE_ACQUIRE && longint'(index) == channel.boundary_index)
        make_dump(ch, index);
    end
  endfunction

  function void apply_command(int ch, ch_cmd_t cmd, sample_index_t index);
    FfeChannel channel = channels[ch];
    case (cmd.op)
      CMD_IDLE: begin
        channel.stop();
        channel.tag++;
        channel.went_idle = 1;
      end
      CMD_START: begin
        if (channel.mode != MODE_IDLE) return;
        channel.tag++;
        if (cmd.start_index < index) begin
          channel.tag++;
          channel.late_start = 1;
          return;
        end
        channel.mode = cmd.mode;
        channel.run = cmd;
        channel.armed = 1;
        channel.running = 0;
        channel.update_taken = 0;
        channel.signal = runs[ch] != null ? runs[ch].signal : null;
      end
      default: ;
    endcase
  endfunction

  function void make_dump(int ch, sample_index_t index);
    FfeChannel channel = channels[ch];
    dump_t dump;
    longint first, last;
    real re, im, sigma, half;
    first = channel.boundary == 1 ? longint'(channel.run.start_index) : channel.boundary_sample(
        channel.boundary - 1) + 1;
    last = longint'(index);
    sigma = FfeSignal::SAMPLE_SIGMA * $sqrt(real'(last - first + 1));
    half = real'(half_spacing(channel.run.spacing)) / 4294967296.0;
    dump = '0;
    dump.tag = channel.tag;
    dump.mode = MODE_ACQUIRE;
    dump.profile = channel.run.profile;
    dump.length_ms = 1;
    dump.spacing = channel.run.spacing;
    dump.ms_in_bit = 5'((channel.boundary - 1) % 20);
    dump.bit_count = 32'((channel.boundary - 1) / 20);
    dump.sample_index = index;
    if (channel.signal != null) begin
      channel.signal.sum(channel.run, first, last, 0.0, re, im);
      dump.ip = 32'(longint'($floor(re + sigma * random.gaussian() + 0.5)));
      dump.qp = 32'(longint'($floor(im + sigma * random.gaussian() + 0.5)));
      channel.signal.sum(channel.run, first, last, half, re, im);
      dump.ie = 32'(longint'($floor(re + sigma * random.gaussian() + 0.5)));
      dump.qe = 32'(longint'($floor(im + sigma * random.gaussian() + 0.5)));
      channel.signal.sum(channel.run, first, last, -half, re, im);
      dump.il = 32'(longint'($floor(re + sigma * random.gaussian() + 0.5)));
      dump.ql = 32'(longint'($floor(im + sigma * random.gaussian() + 0.5)));
    end
    channel.pipeline.push_back(dump);
    channel.pipeline_cycle.push_back(cycle + ch / NUM_LANES + 6);
    if (cycle + ch / NUM_LANES + 6 < next_delivery) next_delivery = cycle + ch / NUM_LANES + 6;
    channel.boundary++;
    channel.boundary_index = channel.boundary_sample(channel.boundary);
  endfunction

  // Move dumps out of the lane pipeline into the mailboxes
  function void deliver_dumps();
    if (cycle + 1 < next_delivery) return;
    next_delivery = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      FfeChannel channel = channels[ch];
      while (channel.pipeline.size() != 0 && channel.pipeline_cycle[0] <= cycle + 1) begin
        dump_t dump = channel.pipeline.pop_front();
        void'(channel.pipeline_cycle.pop_front());
        if (dump.tag != channel.tag) continue;
        if (channel.mbox_pending) begin
          error($sformatf("dump of channel %0d into a pending mailbox", ch));
          continue;
        end
        channel.mbox_pending = 1;
        channel.pending_since = cycle + 1;
        channel.mbox = dump;
        channels_dirty = 1;
        collect_sum(ch, dump);
      end
      if (channel.pipeline.size() != 0 && channel.pipeline_cycle[0] < next_delivery)
        next_delivery = channel.pipeline_cycle[0];
    end
  endfunction

  function void collect_sum(int ch, dump_t dump);
    FfeRun run = runs[ch];
    dump_t sums[5];
    if (run == null || run.ended || !run.cmd_sent || dump.tag != run.tag || run.sums.size() >= 5)
      return;
    run.sums.push_back(dump);
    if (run.sums.size() == 5) begin
      foreach (sums[k]) sums[k] = run.sums[k];
      run.refined = FfeModel::refine(run.entry.frequency, sums, cfg.power_threshold);
      run.judged = 1;
      run.fifth_cycle = cycle + 1;
    end
  endfunction

  // Request in this cycle
  function void check_request();
    FfeRun run;
    mrl_ffe_pkg::ffe_refusal_e expected;
    int ch;
    bit start_busy_allowed;
    int steps;
    bit overshoot;
    if (!attempt) return;
    ch = cfg.channel;
    attempts++;
    last_refusal = vif.refusal;
    last_accepted = vif.request;
    expected = expected_refusal();
    check(vif.status.refusal == vif.refusal, "o_status.refusal differs from o_refusal");
    start_busy_allowed = cycle - release_cycle <= 2;
    foreach (runs[index])
      if (runs[index] != null && !runs[index].cmd_sent
          && (!runs[index].ended || cycle <= runs[index].accept_cycle + 212))
        start_busy_allowed = 1;
    if (vif.refusal == mrl_ffe_pkg::REFUSE_START_BUSY)
      check(start_busy_allowed && vif.status.start_busy, $sformatf(
            "START_BUSY refusal without a held request (status %0b, last release %0d)",
            vif.status.start_busy, release_cycle));
    else check(vif.refusal == expected, $sformatf("refusal %s, expected %s", vif.refusal.name(),
                                                  expected.name()));
    if (!vif.request) return;
    run = new();
    run.channel = ch;
    run.cfg = cfg;
    run.entry = vif.result;
    run.accept_cycle = cycle;
    run.request_index = request_index();
    run.expected_cmd = FfeModel::start_command(cfg, vif.result, run.request_index, steps, overshoot);

    // Hold the model to the stated bounds of the epoch search
    if (steps > 6 || overshoot)
      error($sformatf("epoch search of channel %0d took %0d periods, overshoot %0b", ch, steps,
                      overshoot));
    if (steps > most_epoch_steps) most_epoch_steps = steps;
    run.outcome = mrl_ffe_pkg::OUTCOME_NONE;
    run.signal = pending_signal;
    runs[ch] = run;
  endfunction

  FfeSignal pending_signal;

  function mrl_ffe_pkg::ffe_refusal_e expected_refusal();
    int ch = cfg.channel;
    mrl_acq_pkg::acq_result_t entry = vif.result;
    if ((runs[ch] != null && !runs[ch].ended) || channels[ch].mode != MODE_IDLE
        || channels[ch].slot_valid || channels[ch].went_idle)
      return mrl_ffe_pkg::REFUSE_CHANNEL_BUSY;
    if (!entry.valid || !entry.detected) return mrl_ffe_pkg::REFUSE_NOT_DETECTED;
    if (entry.xcorr) return mrl_ffe_pkg::REFUSE_XCORR;
    if (!entry.refined) return mrl_ffe_pkg::REFUSE_UNREFINED;
    if (request_index() - entry.snap_start_index >= (64'd1 << 26)) return mrl_ffe_pkg::REFUSE_STALE;
    return mrl_ffe_pkg::REFUSE_NONE;
  endfunction

  // Commands from the unit in this cycle
  function void check_commands();
    FfeRun run;
    int ch;
    if (!vif.cmd_valid) return;
    ch = vif.cmd.channel;
    run = runs[ch];
    if (vif.cmd.op == CMD_START) begin
      if (run == null || run.cmd_sent || run.ended) begin
        error($sformatf("unexpected start command for channel %0d", ch));
        return;
      end
      check(!channels[ch].slot_valid, $sformatf("start command to busy slot of channel %0d", ch));
      check(!channels[ch].went_idle, $sformatf("start command to channel %0d as it went idle", ch));
      check(channels[ch].mode == MODE_IDLE, $sformatf("start command to running channel %0d", ch));
      compare_command(vif.cmd, run.expected_cmd);
      if (!run.late_expected)
        check(cycle - run.accept_cycle <= 211, $sformatf("start command %0d cycles after the request",
                                                         cycle - run.accept_cycle));
      run.cmd_sent = 1;
      run.cmd_cycle = cycle;
      run.tag = channels[ch].tag + 1'b1;
      release_cycle = cycle;
    end else if (vif.cmd.op == CMD_IDLE) begin
      if (run == null || !run.judged || !run.refined.below_threshold || run.ended) begin
        error($sformatf("unexpected idle command for channel %0d", ch));
        return;
      end
      check(!channels[ch].went_idle && !channels[ch].late_start,
            $sformatf("weak idle for channel %0d in its idle cycle", ch));
      check(vif.cmd.tag_valid && vif.cmd.tag == run.tag,
            $sformatf("weak idle for channel %0d carries tag %0d (valid %0b), run tag %0d", ch,
                      vif.cmd.tag, vif.cmd.tag_valid, run.tag));
      check(cycle - run.fifth_cycle <= 2000, $sformatf("weak idle %0d cycles after the fifth sum",
                                                       cycle - run.fifth_cycle));
      finish_run(run, mrl_ffe_pkg::OUTCOME_WEAK);
      run.failed_due = cycle + 1;
      pulse_due = cycle + 1;
    end else begin
      error($sformatf("command op %s from the unit", vif.cmd.op.name()));
    end
  endfunction

  function void compare_command(ch_cmd_t seen, ch_cmd_t expected);
    checks++;
    if (seen == expected) return;
    error($sformatf("start of channel %0d: seen index %0d phase %0d code step %0d carrier %0d seed %h sp %0d pr %0d",
                    seen.channel, seen.start_index, seen.code_phase, seen.code_step,
                    seen.carrier_step, seen.g2_seed, seen.spacing, seen.profile));
    error($sformatf("start of channel %0d: model index %0d phase %0d code step %0d carrier %0d seed %h sp %0d pr %0d",
                    expected.channel, expected.start_index, expected.code_phase,
                    expected.code_step, expected.carrier_step, expected.g2_seed,
                    expected.spacing, expected.profile));
  endfunction

  // Updates and starting rates from the unit in this cycle
  function void check_updates();
    FfeRun run;
    int ch;
    ch_upd_t expected;
    sample_index_t last_strobed;
    check(vif.init_valid == vif.upd_valid, "o_init_valid differs from o_upd_valid");
    if (!vif.upd_valid) return;
    ch = vif.upd.channel;
    run = runs[ch];
    if (run == null || !run.judged || run.refined.below_threshold || run.ended) begin
      error($sformatf("unexpected update for channel %0d tag %0d", ch, vif.upd.tag));
      return;
    end
    check(!channels[ch].went_idle && !channels[ch].late_start,
          $sformatf("update for channel %0d in its idle cycle", ch));
    expected = '0;
    expected.kind = UPD_TRACK;
    expected.channel = 4'(ch);
    expected.tag = run.tag;
    expected.apply_index = run.sums[4].sample_index + 1024;
    expected.code_step = run.refined.code_step;
    expected.carrier_step = run.refined.carrier_step;
    expected.ms_offset = '0;
    check(vif.upd == expected, $sformatf(
          "update of channel %0d: seen tag %0d apply %0d code %0d carrier %0d, model tag %0d apply %0d code %0d carrier %0d",
          ch, vif.upd.tag, vif.upd.apply_index, vif.upd.code_step, vif.upd.carrier_step,
          expected.tag, expected.apply_index, expected.code_step, expected.carrier_step));
    if (vif.upd != expected) describe_sums(run);
    check(vif.init.channel == expected.channel && vif.init.tag == expected.tag
          && vif.init.carrier_step == expected.carrier_step && vif.init.code_step == expected.code_step,
          $sformatf("starting rates of channel %0d differ from the update", ch));
    check(cycle - run.fifth_cycle <= 2000, $sformatf("update %0d cycles after the fifth sum",
                                                     cycle - run.fifth_cycle));
    last_strobed = strobe_now ? next_sample : next_sample - 1;
    check(vif.upd.apply_index > last_strobed, "update apply index already passed");

    // Take it into the rate slot
    if ((channels[ch].armed || channels[ch].running) && channels[ch].tag == vif.upd.tag) begin
      channels[ch].update_valid = 1;
      channels[ch].update = vif.upd;
    end else begin
      error($sformatf("update for channel %0d dropped by the channel", ch));
    end
    finish_run(run, mrl_ffe_pkg::OUTCOME_DONE);
    run.update_sent = 1;
    run.update_cycle = cycle;
    pulse_due = cycle + 1;
    if (run.signal != null)
      run.frequency_error = (real'(vif.upd.carrier_step) - run.signal.carrier) * 16.368e6
          / 4294967296.0;
  endfunction

  // Print the model's working for a failing update
  function void describe_sums(FfeRun run);
    if (errors > 20) return;
    foreach (run.sums[k])
      $display("-   sum %0d: ip %0d qp %0d angle %0d", k, run.sums[k].ip, run.sums[k].qp,
               run.refined.angle[k]);
    $display("-   differences %0d %0d %0d %0d, median %0d, corrected %0d %0d %0d %0d, W %0d, C %0d, F %0d",
             run.refined.difference[0], run.refined.difference[1], run.refined.difference[2],
             run.refined.difference[3], run.refined.median, run.refined.corrected[0],
             run.refined.corrected[1], run.refined.corrected[2], run.refined.corrected[3],
             run.refined.weighted, run.refined.correction, run.entry.frequency);
  endfunction

  function void finish_run(FfeRun run, mrl_ffe_pkg::ffe_outcome_e outcome);
    run.ended = 1;
    run.outcome = outcome;
    finished.push_back(run);
  endfunction

  // Interrupt pulses, idle and late start in this cycle
  function void check_pulses();
    bit done_expected, failed_expected;
    done_expected = 0;
    failed_expected = 0;
    if (vif.done || vif.failed || cycle <= pulse_due) begin
      foreach (runs[ch]) begin
        FfeRun run = runs[ch];
        if (run == null) continue;
        if (run.ended && run.outcome == mrl_ffe_pkg::OUTCOME_DONE && run.update_cycle + 1 == cycle)
          done_expected = 1;
        if (run.ended && run.outcome inside {mrl_ffe_pkg::OUTCOME_WEAK, mrl_ffe_pkg::OUTCOME_LATE}
            && run.failed_due == cycle)
          failed_expected = 1;
        if (run.ended && run.outcome == mrl_ffe_pkg::OUTCOME_LATE && run.failed_due == -1
            && cycle > late_window_start)
          failed_expected = vif.failed;
      end
    end
    checks += 2;
    if (vif.done != done_expected)
      error($sformatf("o_done %0b, expected %0b", vif.done, done_expected));
    if (vif.failed != failed_expected)
      error($sformatf("o_failed %0b, expected %0b", vif.failed, failed_expected));

    // Late start and idle end a handover
    if (pulses_set) foreach (runs[ch]) begin
      FfeRun run = runs[ch];
      if (run == null || run.ended) continue;
      if (channels[ch].late_start && run.cmd_sent) begin
        finish_run(run, mrl_ffe_pkg::OUTCOME_LATE);
        run.failed_due = -1;
        late_window_start = cycle;
        late_channel = ch;
        pulse_due = cycle + 5;
      end else if (channels[ch].went_idle) begin
        finish_run(run, mrl_ffe_pkg::OUTCOME_CANCELLED);
      end
    end

    // Accept the failed pulse of a late start within a few cycles
    if (late_channel >= 0 && runs[late_channel] != null && runs[late_channel].failed_due == -1) begin
      if (vif.failed && cycle > late_window_start) begin
        runs[late_channel].failed_due = cycle;
        failed_seen_late = 1;
      end else if (cycle > late_window_start + 4) begin
        error($sformatf("no o_failed within 4 cycles of the late start of channel %0d", late_channel));
        runs[late_channel].failed_due = 0;
      end
    end
  endfunction

  longint late_window_start = 0;
  longint pulse_due = -1;
  longint next_delivery = 0;
  int late_channel = -1;
  bit failed_seen_late = 0;

  // Wait helpers
  task wait_cycles(longint count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Wait until the next cycle to drive has the given place in the frame
  task wait_frame_cycle(int place);
    while ((cycle % 5) != ((strobe_phase + place) % 5)) @(posedge vif.clk);
  endtask

  // Index N(u) for a request attempted a number of cycles from now
  function sample_index_t index_at(longint ahead);
    sample_index_t index = next_sample;
    for (longint c = cycle; c <= cycle + ahead; c++)
      if (strobes_enabled && c % 5 == strobe_phase) index++;
    return index;
  endfunction

  task reset(int length);
    reset_active = 1;
    wait_cycles(length);
    reset_active = 0;
  endtask

  // Write the target and the entry, then request as the register block would
  task request(mrl_ffe_pkg::ffe_cfg_t target, mrl_acq_pkg::acq_result_t entry, FfeSignal signal,
               int retries, output mrl_ffe_pkg::ffe_refusal_e refusal, output bit accepted);
    cfg = target;
    results[target.prn] = entry;
    pending_signal = signal;
    wait_cycles(3);
    forever begin
      attempt = 1;
      @(posedge vif.clk);
      attempt = 0;
      if (last_refusal != mrl_ffe_pkg::REFUSE_START_BUSY || retries == 0) break;
      retries--;
    end
    refusal = last_refusal;
    accepted = last_accepted;
  endtask

  task firmware(ch_cmd_t cmd);
    firmware_queue.push_back(cmd);
  endtask

  task idle_channel(int ch);
    ch_cmd_t cmd = '0;
    cmd.op = CMD_IDLE;
    cmd.channel = 4'(ch);
    firmware(cmd);
  endtask

  // Wait until no handover is open, or give up
  task wait_runs(longint limit, output bit timed_out);
    longint start = cycle;
    bit open;
    timed_out = 0;
    forever begin
      open = 0;
      foreach (runs[ch]) if (runs[ch] != null && !runs[ch].ended) open = 1;
      if (!open) break;
      if (cycle - start > limit) begin
        timed_out = 1;
        foreach (runs[ch])
          if (runs[ch] != null && !runs[ch].ended) begin
            error($sformatf("handover on channel %0d did not end (sent %0b, sums %0d)", ch,
                            runs[ch].cmd_sent, runs[ch].sums.size()));
            finish_run(runs[ch], mrl_ffe_pkg::OUTCOME_NONE);
          end
        break;
      end
      wait_cycles(50);
    end
    wait_cycles(10);
  endtask

  // Compare the unit's view of a channel with the last handover
  function void check_channel(int ch);
    mrl_ffe_pkg::ffe_ch_status_t status = vif.ffe_ch_status[ch];
    FfeRun run = runs[ch];
    mrl_ffe_pkg::ffe_state_e state;
    if (run == null) return;
    state = run.ended ? mrl_ffe_pkg::FFE_IDLE : run.cmd_sent ? mrl_ffe_pkg::FFE_ACQUIRE
        : mrl_ffe_pkg::FFE_STARTING;
    check(status.state == state, $sformatf("channel %0d state %s, expected %s", ch,
                                           status.state.name(), state.name()));
    check(status.outcome == run.outcome, $sformatf("channel %0d outcome %s, expected %s", ch,
                                                   status.outcome.name(), run.outcome.name()));
    check(status.prn == run.cfg.prn, $sformatf("channel %0d PRN %0d, expected %0d", ch,
                                               status.prn, run.cfg.prn));
  endfunction

  // Idle every channel that is not idle and forget the handovers
  task clear_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check_channel(ch);
      if (channels[ch].mode != MODE_IDLE) idle_channel(ch);
    end
    wait_cycles(40);
    foreach (runs[ch]) runs[ch] = null;
  endtask
endclass
