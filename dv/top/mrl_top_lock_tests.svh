// Loss of lock tests

    localparam int LOCK_CHANNELS = 4;
    localparam int LOCK_VICTIM = 1;
    localparam int LOCK_WINDOW = 10;
    localparam int CN0_WINDOW = 5;
    localparam int LOCK_DECLARE = 22938;
    localparam int LOCK_LOSE = 16384;
    localparam int CN0_DECLARE = 57344;
    localparam int CN0_LOSE = 52429;
    localparam int LOCK_SERVICE_CYCLES = 260;

    // Lock detector settings as written to the registers
    typedef struct {
      int lock_window;
      longint lock_declare;
      longint lock_lose;
      int cn0_window;
      longint cn0_declare;
      longint cn0_lose;
    } lock_settings_t;

    // Lock detector state of one channel
    typedef struct {
      bit started;
      int last_profile;
      int last_length;
      bit prev_valid;
      longint prev_i;
      longint prev_q;
      int lock_count;
      longint lock_acc;
      int cn0_count;
      longint cn0_acc;
      bit cn0_open_unsure;
      bit carrier_lock;
      bit code_lock;
      longint lock_sum;
      longint cn0_sum;
      bit cn0_sum_unsure;
      int lock_windows;
      int cn0_windows;
    } lock_model_t;

    // Record one predicted fall of a lock flag
    typedef struct {
      int channel;
      int dump;
      string flag;
    } lock_loss_t;

    lock_settings_t lock_settings;
    lock_model_t lock_model[LOCK_CHANNELS];
    lock_loss_t lock_losses[$];

    function bit fits_q15(longint value, int shift);
      longint shifted;
      shifted = value >>> shift;
      return shifted >= -32768 && shifted <= 32767;
    endfunction

    function longint ratio_q15(longint numerator, longint denominator);
      if (denominator == 0) return 0;
      return (numerator <<< 15) / denominator;
    endfunction

    function longint sign_of(longint value);
      return (value > 0) ? 1 : (value < 0) ? -1 : 0;
    endfunction

    // Apply one dump to the model and list any fall of a flag
    function void lock_model_step(dump_t dump, int channel, int index);
      lock_model_t state;
      longint ip, qp, pi, pq, i1, q1, i2, q2, p, diff, r;
      int shift;
      bit was_carrier, was_code;
      state = lock_model[channel];

      // Restart the windows on a profile or length change
      if (state.started && (int'(dump.profile) != state.last_profile ||
                            int'(dump.length_ms) != state.last_length)) begin
        state.prev_valid = 0;
        state.lock_count = 0;
        state.lock_acc = 0;
        state.cn0_count = 0;
        state.cn0_acc = 0;
        state.cn0_open_unsure = 0;
      end

      // Normalize the prompt pair
      ip = longint'(dump.ip);
      qp = longint'(dump.qp);
      pi = state.prev_valid ? state.prev_i : 0;
      pq = state.prev_valid ? state.prev_q : 0;
      shift = 0;
      while (shift < 16 && !(fits_q15(ip, shift) && fits_q15(qp, shift) && fits_q15(pi, shift) &&
                             fits_q15(pq, shift)))
        shift++;
      i1 = pi >>> shift;
      q1 = pq >>> shift;
      i2 = ip >>> shift;
      q2 = qp >>> shift;
      p = i2 * i2 + q2 * q2;

      // Phase lock window
      diff = i2 * i2 - q2 * q2;
      r = sign_of(diff) * ratio_q15(diff < 0 ? -diff : diff, p);
      state.lock_acc += r;
      state.lock_count++;
      was_carrier = state.carrier_lock;
      if (state.lock_count == lock_settings.lock_window) begin
        state.carrier_lock = state.lock_acc >=
            (was_carrier ? lock_settings.lock_lose : lock_settings.lock_declare) * lock_settings.lock_window;
        state.lock_sum = state.lock_acc;
        state.lock_acc = 0;
        state.lock_count = 0;
        state.lock_windows++;
      end

      // Power ratio window. A window with a prompt I of 0 is marked, because the sign wipe of 0 is
      // not defined and its sum cannot be predicted.
      if (state.prev_valid) begin
        longint a1, b1, a2, b2, nbp, wbp;
        if (i1 == 0 || i2 == 0) state.cn0_open_unsure = 1;
        a1 = i1 < 0 ? -i1 : i1;
        b1 = i1 < 0 ? -q1 : q1;
        a2 = i2 < 0 ? -i2 : i2;
        b2 = i2 < 0 ? -q2 : q2;
        nbp = (a1 + a2) * (a1 + a2) + (b1 + b2) * (b1 + b2);
        wbp = i1 * i1 + q1 * q1 + i2 * i2 + q2 * q2;
        state.cn0_acc += ratio_q15(nbp, wbp);
        state.cn0_count++;
      end
      was_code = state.code_lock;
      if (state.cn0_count == lock_settings.cn0_window) begin
        state.code_lock = state.cn0_acc >=
            (was_code ? lock_settings.cn0_lose : lock_settings.cn0_declare) * lock_settings.cn0_window;
        state.cn0_sum = state.cn0_acc;
        state.cn0_sum_unsure = state.cn0_open_unsure;
        state.cn0_acc = 0;
        state.cn0_count = 0;
        state.cn0_open_unsure = 0;
        state.cn0_windows++;
      end

      // Note falls of either flag
      if (was_carrier && !state.carrier_lock) lock_losses.push_back('{channel: channel, dump: index, flag: "carrier"});
      if (was_code && !state.code_lock) lock_losses.push_back('{channel: channel, dump: index, flag: "code"});

      // Close the service
      state.prev_i = ip;
      state.prev_q = qp;
      state.prev_valid = 1;
      state.last_profile = int'(dump.profile);
      state.last_length = int'(dump.length_ms);
      state.started = 1;
      lock_model[channel] = state;
    endfunction

    // Reset and place one satellite per channel, each on a code epoch at its start with a bit edge 1 ms later
    task place_lock_sky(output longint starts[LOCK_CHANNELS]);
      reset_dut(4);
      rf.sample_number = 0;
      rf.satellites.delete();
      rf.band_limited = 0;
      rf.format = FORMAT_REAL;
      rf.if_hz = 4.092e6;
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        starts[ch] = 1500 + 200 * ch + longint'(rng.below(150));
        place_bit_satellite(2 * ch + 3, real'(rng.range(-4000, 4000)), starts[ch]);
      end
      set_front_end(FORMAT_REAL, IF_STEP_4092);
    endtask

    // Start every channel in track on its satellite's code epoch and carrier phase
    task start_lock_channels(longint starts[LOCK_CHANNELS], int profiles[LOCK_CHANNELS], bit give_rates);
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        command_t command;
        bit refused;
        bit [63:0] applied;
        command = matched_start(64'(starts[ch] - 8), rf.satellites[ch]);
        command.profile = 2'(profiles[ch]);
        command.carrier_phase = truth_carrier_phase(rf.satellites[ch], starts[ch]);
        issue(ch, command, refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", ch));
        if (give_rates) hand_rates(ch, command);
        $display("[%0d] channel %0d on PRN %0d (%.1f dB-Hz, %.0f Hz), profile %0d, start %0d", now(), ch,
                 rf.satellites[ch].prn, rf.satellites[ch].cn0_dbhz, rf.satellites[ch].doppler_hz, profiles[ch],
                 starts[ch]);
      end
    endtask

    // Wait until the generator has made the given sample
    task wait_generated(longint sample);
      while (longint'(rf.sample_number) <= sample) wait_cycles(1);
    endtask

    // Stop the stream and replay every dump of the test through the detector model
    task replay_lock_model();
      stream_on = 0;
      wait_cycles(2000);
      keep_popped = 0;
      lock_losses.delete();
      foreach (lock_model[ch]) lock_model[ch] = '{default: 0};
      foreach (popped[k]) begin
        int ch;
        ch = popped[k].channel;
        if (ch >= LOCK_CHANNELS) begin
          fail($sformatf("dump of idle channel %0d", ch));
          continue;
        end
        lock_model_step(popped[k].dump, ch, k);
      end
      foreach (lock_losses[j])
        $display("[%0d] model: channel %0d %s lock falls with the %0d ms dump of profile %0d ending at sample %0d",
                 now(), lock_losses[j].channel, lock_losses[j].flag, popped[lock_losses[j].dump].dump.length_ms,
                 popped[lock_losses[j].dump].dump.profile, popped[lock_losses[j].dump].dump.sample_index);
    endtask

    // Check the first predicted fall of a victim against a sample bound and the rise of o_irq
    task check_first_loss(int first_loss, longint bound_index, longint irq_seen);
      longint pop_cycle;
      checks++;
      if (first_loss < 0) begin
        fail("the model predicts no loss of lock");
        return;
      end
      pop_cycle = popped[first_loss].cycle - origin;
      checks++;
      if (longint'(popped[first_loss].dump.sample_index) > bound_index)
        fail($sformatf("first loss at sample %0d, past the bound %0d", popped[first_loss].dump.sample_index,
                       bound_index));
      checks++;
      if (irq_seen < pop_cycle || irq_seen > pop_cycle + LOCK_SERVICE_CYCLES)
        fail($sformatf("o_irq at cycle %0d, the deciding dump was popped at cycle %0d", irq_seen, pop_cycle));
    endtask

    // Compare the status words of every channel with the model's last windows
    task compare_lock_status(bit [LOCK_CHANNELS-1:0] cn0_windows_due = '1);
      bit carrier, code;
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        bit [31:0] lock_sum, cn0_sum;
        read_lock_flags(ch, carrier, code);
        read_indexed("LOOP_CH_LOCK_SUM", ch, lock_sum);
        read_indexed("LOOP_CH_CN0_SUM", ch, cn0_sum);
        $display("[%0d] channel %0d: %0d and %0d windows, LOCK_SUM %0d (model %0d), CN0_SUM %0d (model %0d), flags %0d%0d (model %0d%0d)",
                 now(), ch, lock_model[ch].lock_windows, lock_model[ch].cn0_windows, $signed(lock_sum), lock_model[ch].lock_sum,
                 cn0_sum, lock_model[ch].cn0_sum, carrier, code, lock_model[ch].carrier_lock, lock_model[ch].code_lock);
        checks++;
        if (lock_model[ch].lock_windows == 0 || (cn0_windows_due[ch] && lock_model[ch].cn0_windows == 0))
          fail($sformatf("channel %0d closed no window", ch));
        expect_equal($sformatf("LOOP_CH_LOCK_SUM_%0d", ch), longint'($signed(lock_sum)), lock_model[ch].lock_sum);
        if (lock_model[ch].cn0_sum_unsure)
          $display("[%0d] channel %0d CN0_SUM not compared: a prompt I of 0 in its window", now(), ch);
        else
          expect_equal($sformatf("LOOP_CH_CN0_SUM_%0d", ch), longint'(cn0_sum), lock_model[ch].cn0_sum);
        expect_equal($sformatf("LOOP_CH_STATUS_%0d lock flags", ch), {carrier, code},
                     {lock_model[ch].carrier_lock, lock_model[ch].code_lock});
      end
      expect_equal("dump errors", dump_errors, 0);
    endtask

    // Write the lock detector registers from the settings and read LOSE_CONFIG back
    task write_lock_settings();
      bit [31:0] lose;
      write_reg("LOOP_LOCK_CONFIG", regs.put_field("LOOP_LOCK_CONFIG_LOCK_WINDOW", 32'(lock_settings.lock_window)) |
                                    regs.put_field("LOOP_LOCK_CONFIG_LOCK_THRESHOLD", 32'(lock_settings.lock_declare)));
      write_reg("LOOP_CN0_CONFIG", regs.put_field("LOOP_CN0_CONFIG_CN0_WINDOW", 32'(lock_settings.cn0_window)) |
                                   regs.put_field("LOOP_CN0_CONFIG_CN0_THRESHOLD", 32'(lock_settings.cn0_declare)));
      lose = regs.put_field("LOOP_LOSE_CONFIG_LOCK_LOSE", 32'(lock_settings.lock_lose)) |
             regs.put_field("LOOP_LOSE_CONFIG_CN0_LOSE", 32'(lock_settings.cn0_lose));
      write_reg("LOOP_LOSE_CONFIG", lose);
      read_expect("LOOP_LOSE_CONFIG", lose, "after the write");
    endtask

    task read_lock_flags(int ch, output bit carrier, output bit code);
      bit [31:0] status;
      read_indexed("LOOP_CH_STATUS", ch, status);
      carrier = regs.get_field("LOOP_CH_STATUS_CARRIER_LOCK", status);
      code = regs.get_field("LOOP_CH_STATUS_CODE_LOCK", status);
    endtask

    // Track four satellites to lock, turn one off and watch its channel lose lock
    task test_lock_lost();
      longint starts[LOCK_CHANNELS];
      bit carrier, code, all_locked;
      bit [31:0] data, lock_lost_bit;
      longint off_index, off_cycle, irq_seen, bound_index, limit;
      int first_loss;

      // Place the sky and start the stream with sample 0 on IF phase 0
      lock_settings = '{lock_window: LOCK_WINDOW, lock_declare: LOCK_DECLARE, lock_lose: LOCK_LOSE,
                        cn0_window: CN0_WINDOW, cn0_declare: CN0_DECLARE, cn0_lose: CN0_LOSE};
      place_lock_sky(starts);
      program_dump_lengths('{1, 1, 1, 1});
      write_reg("LOOP_BITSYNC_CONFIG", regs.put_field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                       regs.put_field("LOOP_BITSYNC_CONFIG_MARGIN", 1));

      // Set the lock detectors with hysteresis and enable the loss interrupt
      write_lock_settings();
      lock_lost_bit = 32'(regs.value("INT_LOCK_LOST_MASK"));
      write_reg("INT_ENABLE", lock_lost_bit);
      keep_popped = 1;
      stream_on = 1;
      wait_cycles(40);

      start_lock_channels(starts, '{0, 1, 2, 3}, 1);

      // Wait up to 20 ms for both flags on every channel
      all_locked = 0;
      while (!all_locked && next_index < 64'(20 * SAMPLES_PER_MS)) begin
        wait_sample(next_index + 64'(SAMPLES_PER_MS / 4));
        all_locked = 1;
        for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
          read_lock_flags(ch, carrier, code);
          if (!(carrier && code)) all_locked = 0;
        end
      end
      checks++;
      if (!all_locked) fail("not every channel locked within 20 ms");
      $display("[%0d] every channel locked after %.2f ms of signal", now(), real'(next_index) / real'(SAMPLES_PER_MS));
      read_expect("CH_LOCK_LOST", 0, "before any loss");
      read_reg("INT_STATUS", data);
      expect_equal("INT_STATUS.LOCK_LOST before any loss", data & lock_lost_bit, 0);
      expect_equal("o_irq before any loss", pins.irq, 0);

      // Let the locked channels run, then remove the victim's signal from the generator
      wait_sample(next_index + 64'(3 * SAMPLES_PER_MS));
      rf.satellites[LOCK_VICTIM].amplitude = 0.0;
      off_index = longint'(rf.sample_number);
      off_cycle = now();
      $display("[%0d] PRN %0d of channel %0d turned off from sample %0d", now(), rf.satellites[LOCK_VICTIM].prn,
               LOCK_VICTIM, off_index);

      // Expect o_irq within two windows of the longer detector after the last signal sample
      bound_index = off_index + longint'(2 * LOCK_WINDOW + 1) * SAMPLES_PER_MS;
      limit = (bound_index - off_index) * longint'(FRAME_CYCLES) + LOCK_SERVICE_CYCLES + 100;
      wait_irq(1, int'(limit), irq_seen);
      checks++;
      if (irq_seen < 0) begin
        fail($sformatf("o_irq did not rise within %0d cycles of the signal loss", limit));
      end else begin
        $display("[%0d] o_irq rose %.2f ms after the signal loss", irq_seen,
                 real'(irq_seen - off_cycle) / real'(FRAME_CYCLES * SAMPLES_PER_MS));
        read_reg("INT_STATUS", data);
        expect_equal("INT_STATUS.LOCK_LOST after the loss", data & lock_lost_bit, lock_lost_bit);
        read_expect("CH_LOCK_LOST", 1 << LOCK_VICTIM, "after the loss");
      end

      // Wait for both flags of the victim to fall, then clear the loss bits
      do begin
        read_lock_flags(LOCK_VICTIM, carrier, code);
        if (carrier || code) wait_sample(next_index + 64'(SAMPLES_PER_MS / 4));
      end while ((carrier || code) && next_index <= 64'(bound_index + SAMPLES_PER_MS));
      expect_equal($sformatf("channel %0d flags within the bound", LOCK_VICTIM), {carrier, code}, 0);
      $display("[%0d] both flags of channel %0d clear at sample %0d", now(), LOCK_VICTIM, next_index);
      write_reg("CH_LOCK_LOST", 32'hFFFF);
      write_reg("INT_STATUS", lock_lost_bit);
      read_expect("CH_LOCK_LOST", 0, "after the W1C");
      read_reg("INT_STATUS", data);
      expect_equal("INT_STATUS.LOCK_LOST after the W1C", data & lock_lost_bit, 0);
      wait_cycles(2);
      expect_equal("o_irq after the W1C", pins.irq, 0);

      // Run 5 ms more and check that no other channel lost lock
      wait_sample(next_index + 64'(5 * SAMPLES_PER_MS));
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        if (ch == LOCK_VICTIM) continue;
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d flags at the end", ch), {carrier, code}, 2'b11);
      end
      read_expect("CH_LOCK_LOST", 0, "at the end");
      read_reg("INT_STATUS", data);
      expect_equal("INT_STATUS.LOCK_LOST at the end", data & lock_lost_bit, 0);
      $display("[%0d] %.1f ms of signal", now(), real'(next_index) / real'(SAMPLES_PER_MS));

      // Stop the stream and replay every dump through the detector model
      replay_lock_model();
      first_loss = -1;
      foreach (lock_losses[j]) begin
        checks++;
        if (lock_losses[j].channel != LOCK_VICTIM)
          fail($sformatf("model loses %s lock on channel %0d", lock_losses[j].flag, lock_losses[j].channel));
        else if (first_loss < 0) first_loss = lock_losses[j].dump;
      end
      check_first_loss(first_loss, bound_index, irq_seen);
      compare_lock_status();
    endtask

    // Track four satellites with the lock detector settings of reset, then remove one
    task test_lock_lost_defaults();
      localparam int VICTIM = 2;
      longint starts[LOCK_CHANNELS];
      bit carrier, code;
      bit [31:0] data, lock_lost_bit, lock_word, cn0_word, lose_word;
      longint off_index, off_cycle, irq_seen, bound_index, limit, checked_index;
      int first_loss;

      // Take the settings from the reset values and check that the registers hold them
      place_lock_sky(starts);
      lock_word = 32'(regs.value("LOOP_LOCK_CONFIG_RESET"));
      cn0_word = 32'(regs.value("LOOP_CN0_CONFIG_RESET"));
      lose_word = 32'(regs.value("LOOP_LOSE_CONFIG_RESET"));
      read_expect("LOOP_LOCK_CONFIG", lock_word, "after reset");
      read_expect("LOOP_CN0_CONFIG", cn0_word, "after reset");
      read_expect("LOOP_LOSE_CONFIG", lose_word, "after reset");
      lock_settings.lock_window = int'(regs.get_field("LOOP_LOCK_CONFIG_LOCK_WINDOW", lock_word));
      lock_settings.lock_declare = longint'($signed(16'(regs.get_field("LOOP_LOCK_CONFIG_LOCK_THRESHOLD", lock_word))));
      lock_settings.lock_lose = longint'($signed(16'(regs.get_field("LOOP_LOSE_CONFIG_LOCK_LOSE", lose_word))));
      lock_settings.cn0_window = int'(regs.get_field("LOOP_CN0_CONFIG_CN0_WINDOW", cn0_word));
      lock_settings.cn0_declare = longint'(regs.get_field("LOOP_CN0_CONFIG_CN0_THRESHOLD", cn0_word));
      lock_settings.cn0_lose = longint'(regs.get_field("LOOP_LOSE_CONFIG_CN0_LOSE", lose_word));
      $display("[%0d] reset settings: windows %0d and %0d, phase lock %0d and %0d, power ratio %0d and %0d", now(),
               lock_settings.lock_window, lock_settings.cn0_window, lock_settings.lock_declare,
               lock_settings.lock_lose, lock_settings.cn0_declare, lock_settings.cn0_lose);
      checks++;
      if (lock_settings.lock_window < 2 || lock_settings.cn0_window < 2 ||
          lock_settings.lock_lose >= lock_settings.lock_declare || lock_settings.cn0_lose >= lock_settings.cn0_declare ||
          lock_settings.lock_lose <= 0 || lock_settings.cn0_lose == 0)
        fail("the reset settings give no window or no hysteresis");

      // Run open loop on the reset profiles, with no write to a loop register
      lock_lost_bit = 32'(regs.value("INT_LOCK_LOST_MASK"));
      write_reg("INT_ENABLE", lock_lost_bit);
      keep_popped = 1;
      stream_on = 1;
      wait_cycles(40);
      start_lock_channels(starts, '{0, 1, 2, 3}, 0);

      // Check both flags of every channel once each has closed its first windows
      checked_index = 0;
      foreach (starts[ch]) checked_index = starts[ch] > checked_index ? starts[ch] : checked_index;
      checked_index += longint'(lock_settings.cn0_window + 1) * SAMPLES_PER_MS + SAMPLES_PER_MS / 4;
      off_index = last_before(rf.satellites[VICTIM], rf.satellites[VICTIM].chips_at(starts[VICTIM]) +
                              (real'(lock_settings.lock_window) + 0.5) * real'(CODE_LENGTH));

      // Remove the victim's signal between its last dump of the first phase lock window and the next one
      wait_generated(off_index);
      rf.satellites[VICTIM].amplitude = 0.0;
      off_index = longint'(rf.sample_number);
      off_cycle = now();
      $display("[%0d] PRN %0d of channel %0d turned off from sample %0d", now(), rf.satellites[VICTIM].prn, VICTIM,
               off_index);
      wait_sample(64'(checked_index));
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d flags after the first windows", ch), {carrier, code}, 2'b11);
      end
      read_expect("CH_LOCK_LOST", 0, "before any loss");

      // Expect o_irq by the end of the second windows
      bound_index = starts[VICTIM] + longint'(2 * lock_settings.cn0_window + 1) * SAMPLES_PER_MS + 100;
      limit = (bound_index - longint'(next_index)) * longint'(FRAME_CYCLES) + LOCK_SERVICE_CYCLES + 100;
      wait_irq(1, int'(limit), irq_seen);
      checks++;
      if (irq_seen < 0) begin
        fail($sformatf("o_irq did not rise within %0d cycles", limit));
      end else begin
        $display("[%0d] o_irq rose %.2f ms after the signal loss", irq_seen,
                 real'(irq_seen - off_cycle) / real'(FRAME_CYCLES * SAMPLES_PER_MS));
        read_reg("INT_STATUS", data);
        expect_equal("INT_STATUS.LOCK_LOST after the loss", data & lock_lost_bit, lock_lost_bit);
        read_expect("CH_LOCK_LOST", 1 << VICTIM, "after the loss");
      end

      // Let every channel close its second windows, and check that no other channel lost lock
      wait_sample(64'(bound_index + SAMPLES_PER_MS / 2));
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        if (ch == VICTIM) continue;
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d flags at the end", ch), {carrier, code}, 2'b11);
      end
      read_expect("CH_LOCK_LOST", 1 << VICTIM, "at the end");
      $display("[%0d] %.1f ms of signal", now(), real'(next_index) / real'(SAMPLES_PER_MS));

      // Replay the dumps and check the falls
      replay_lock_model();
      first_loss = -1;
      foreach (lock_losses[j]) begin
        checks++;
        if (lock_losses[j].channel != VICTIM)
          fail($sformatf("model loses %s lock on channel %0d", lock_losses[j].flag, lock_losses[j].channel));
        else if (first_loss < 0) first_loss = lock_losses[j].dump;
      end
      check_first_loss(first_loss, bound_index, irq_seen);
      compare_lock_status();
    endtask

    // Lose lock on 20 ms dumps and after a profile change
    task test_lock_lost_profiles();
      localparam int STEP_VICTIM = 0;
      localparam int CHANGE_VICTIM = 1;
      localparam int LONG_PROFILE = 3;
      localparam int CHANGED_PROFILE = 1;
      longint starts[LOCK_CHANNELS];
      longint step_index, off_index, change_edge, long_edge, bound_index;
      int first_loss[LOCK_CHANNELS];
      bit carrier, code, refused;
      bit [63:0] applied;
      bit [31:0] data, lock_lost_bit;
      command_t command;

      // Judge every dump alone for phase lock, so a 20 ms dump closes its own window
      lock_settings = '{lock_window: 1, lock_declare: LOCK_DECLARE, lock_lose: LOCK_LOSE,
                        cn0_window: CN0_WINDOW, cn0_declare: CN0_DECLARE, cn0_lose: CN0_LOSE};
      place_lock_sky(starts);
      program_dump_lengths('{1, 2, 1, 20});
      write_reg("LOOP_BITSYNC_CONFIG", regs.put_field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                       regs.put_field("LOOP_BITSYNC_CONFIG_MARGIN", 1));
      write_lock_settings();
      lock_lost_bit = 32'(regs.value("INT_LOCK_LOST_MASK"));
      write_reg("INT_ENABLE", lock_lost_bit);
      keep_popped = 1;
      stream_on = 1;
      wait_cycles(40);
      start_lock_channels(starts, '{LONG_PROFILE, 0, 2, LONG_PROFILE}, 1);

      // Move one channel to the 2 ms profile once it is bit synced, so the change applies at its next bit edge
      wait_sample(64'(starts[CHANGE_VICTIM] + 5 * SAMPLES_PER_MS));
      command = '{op: CMD_PROFILE, mode: MODE_TRACK, spacing: SPACING_HALF, default: 0};
      command.profile = 2'(CHANGED_PROFILE);
      issue(CHANGE_VICTIM, command, refused, applied);
      if (refused) fail($sformatf("profile change of channel %0d refused", CHANGE_VICTIM));
      checks++;
      if (!corr.channels[CHANGE_VICTIM].bit_synced) fail($sformatf("channel %0d not bit synced", CHANGE_VICTIM));

      // Check the flags before the long dumps start, the code flag only where 1 ms pairs made a window
      long_edge = last_before(rf.satellites[STEP_VICTIM], real'(CODE_LENGTH * MS_PER_BIT * 2));
      wait_sample(64'(long_edge - SAMPLES_PER_MS / 2));
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d carrier flag before the long dumps", ch), carrier, 1);
        if (ch == CHANGE_VICTIM || ch == 2)
          expect_equal($sformatf("channel %0d code flag before the long dumps", ch), code, 1);
      end

      // Turn the carrier of one 20 ms channel by a quarter cycle right after its first bit edge in sync
      wait_generated(long_edge + 1);
      rf.satellites[STEP_VICTIM].carrier_phase_cycles += 0.25;
      step_index = longint'(rf.sample_number);
      $display("[%0d] carrier of PRN %0d (channel %0d) turned by a quarter cycle from sample %0d", now(),
               rf.satellites[STEP_VICTIM].prn, STEP_VICTIM, step_index);

      // Remove the other victim's signal after its first 2 ms dump on the new profile
      change_edge = last_before(rf.satellites[CHANGE_VICTIM], real'(CODE_LENGTH * MS_PER_BIT * 2));
      off_index = last_before(rf.satellites[CHANGE_VICTIM], real'(CODE_LENGTH * (MS_PER_BIT * 2 + 3)));
      wait_generated(off_index);
      rf.satellites[CHANGE_VICTIM].amplitude = 0.0;
      off_index = longint'(rf.sample_number);
      $display("[%0d] PRN %0d of channel %0d turned off from sample %0d, its profile changed at sample %0d", now(),
               rf.satellites[CHANGE_VICTIM].prn, CHANGE_VICTIM, off_index, change_edge);

      // Expect only the profile-change victim to have lost lock before the first 20 ms dumps end
      wait_sample(64'(long_edge + 18 * SAMPLES_PER_MS));
      read_expect("CH_LOCK_LOST", 1 << CHANGE_VICTIM, "before the first 20 ms dumps end");
      read_reg("INT_STATUS", data);
      expect_equal("INT_STATUS.LOCK_LOST after the first loss", data & lock_lost_bit, lock_lost_bit);
      expect_equal("o_irq after the first loss", pins.irq, 1);

      // Expect the quarter turn to clear the carrier flag with the first 20 ms dump
      bound_index = 0;
      foreach (starts[ch]) begin
        longint edge_index;
        if (ch != STEP_VICTIM && ch != 3) continue;
        edge_index = last_before(rf.satellites[ch], real'(CODE_LENGTH * MS_PER_BIT * 3));
        if (edge_index > bound_index) bound_index = edge_index;
      end
      wait_sample(64'(bound_index + SAMPLES_PER_MS / 2));
      read_expect("CH_LOCK_LOST", (1 << CHANGE_VICTIM) | (1 << STEP_VICTIM), "after the first 20 ms dumps");
      read_lock_flags(STEP_VICTIM, carrier, code);
      expect_equal($sformatf("channel %0d carrier flag after the quarter turn", STEP_VICTIM), carrier, 0);
      for (int ch = 2; ch < LOCK_CHANNELS; ch++) begin
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d carrier flag at the end", ch), carrier, 1);
      end
      $display("[%0d] %.1f ms of signal", now(), real'(next_index) / real'(SAMPLES_PER_MS));

      // Replay the dumps and place each victim's first fall
      replay_lock_model();
      foreach (first_loss[ch]) first_loss[ch] = -1;
      foreach (lock_losses[j]) begin
        int ch;
        ch = lock_losses[j].channel;
        checks++;
        if (ch != STEP_VICTIM && ch != CHANGE_VICTIM)
          fail($sformatf("model loses %s lock on channel %0d", lock_losses[j].flag, ch));
        else if (first_loss[ch] < 0) first_loss[ch] = lock_losses[j].dump;
      end
      checks++;
      if (first_loss[STEP_VICTIM] < 0 || first_loss[CHANGE_VICTIM] < 0) begin
        fail("the model misses the loss of a victim");
      end else begin
        dump_t dump;
        dump = popped[first_loss[STEP_VICTIM]].dump;
        checks++;
        if (int'(dump.length_ms) != 20 || int'(dump.profile) != LONG_PROFILE || longint'(dump.sample_index) < step_index)
          fail($sformatf("channel %0d falls with %s", STEP_VICTIM, dump_text(dump)));
        dump = popped[first_loss[CHANGE_VICTIM]].dump;
        checks++;
        if (int'(dump.profile) != CHANGED_PROFILE || int'(dump.length_ms) != 2 || longint'(dump.sample_index) < off_index)
          fail($sformatf("channel %0d falls with %s", CHANGE_VICTIM, dump_text(dump)));
      end
      compare_lock_status(4'b0110);
    endtask
