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
      if (state.lock_count == LOCK_WINDOW) begin
        state.carrier_lock = state.lock_acc >= longint'(was_carrier ? LOCK_LOSE : LOCK_DECLARE) * LOCK_WINDOW;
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
      if (state.cn0_count == CN0_WINDOW) begin
        state.code_lock = state.cn0_acc >= longint'(was_code ? CN0_LOSE : CN0_DECLARE) * CN0_WINDOW;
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

    task read_lock_flags(int ch, output bit carrier, output bit code);
      bit [31:0] status;
      read_indexed("LOOP_CH_STATUS", ch, status);
      carrier = regs.get_field("LOOP_CH_STATUS_CARRIER_LOCK", status);
      code = regs.get_field("LOOP_CH_STATUS_CODE_LOCK", status);
    endtask

    // Track four satellites to lock, turn one off and watch its channel lose lock
    task test_lock_lost();
      longint starts[LOCK_CHANNELS];
      bit carrier, code, all_locked, refused;
      bit [63:0] applied;
      bit [31:0] data, lock_lost_bit;
      longint off_index, off_cycle, irq_seen, bound_index, limit;
      int first_loss;

      // Place the sky and start the stream with sample 0 on IF phase 0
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
      program_dump_lengths('{1, 1, 1, 1});
      write_reg("LOOP_BITSYNC_CONFIG", regs.put_field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                       regs.put_field("LOOP_BITSYNC_CONFIG_MARGIN", 1));

      // Set the lock detectors with hysteresis and enable the loss interrupt
      write_reg("LOOP_LOCK_CONFIG", regs.put_field("LOOP_LOCK_CONFIG_LOCK_WINDOW", LOCK_WINDOW) |
                                    regs.put_field("LOOP_LOCK_CONFIG_LOCK_THRESHOLD", LOCK_DECLARE));
      write_reg("LOOP_CN0_CONFIG", regs.put_field("LOOP_CN0_CONFIG_CN0_WINDOW", CN0_WINDOW) |
                                   regs.put_field("LOOP_CN0_CONFIG_CN0_THRESHOLD", CN0_DECLARE));
      write_reg("LOOP_LOSE_CONFIG", regs.put_field("LOOP_LOSE_CONFIG_LOCK_LOSE", LOCK_LOSE) |
                                    regs.put_field("LOOP_LOSE_CONFIG_CN0_LOSE", CN0_LOSE));
      read_expect("LOOP_LOSE_CONFIG", regs.put_field("LOOP_LOSE_CONFIG_LOCK_LOSE", LOCK_LOSE) |
                                      regs.put_field("LOOP_LOSE_CONFIG_CN0_LOSE", CN0_LOSE), "after the write");
      lock_lost_bit = 32'(regs.value("INT_LOCK_LOST_MASK"));
      write_reg("INT_ENABLE", lock_lost_bit);
      keep_popped = 1;
      stream_on = 1;
      wait_cycles(40);

      // Start every channel in track on its satellite's code epoch and carrier phase
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        command_t command;
        command = matched_start(64'(starts[ch] - 8), rf.satellites[ch]);
        command.profile = 2'(ch % NUM_PROFILES);
        command.carrier_phase = truth_carrier_phase(rf.satellites[ch], starts[ch]);
        issue(ch, command, refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", ch));
        hand_rates(ch, command);
        $display("[%0d] channel %0d on PRN %0d (%.1f dB-Hz, %.0f Hz), start %0d", now(), ch,
                 rf.satellites[ch].prn, rf.satellites[ch].cn0_dbhz, rf.satellites[ch].doppler_hz, starts[ch]);
      end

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
      stream_on = 0;
      wait_cycles(2000);
      keep_popped = 0;
      first_loss = -1;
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

      // Check the predicted falls against the victim and the bound
      foreach (lock_losses[j]) begin
        dump_t dump;
        dump = popped[lock_losses[j].dump].dump;
        $display("[%0d] model: channel %0d %s lock falls with the dump ending at sample %0d", now(),
                 lock_losses[j].channel, lock_losses[j].flag, dump.sample_index);
        checks++;
        if (lock_losses[j].channel != LOCK_VICTIM)
          fail($sformatf("model loses %s lock on channel %0d", lock_losses[j].flag, lock_losses[j].channel));
        else if (first_loss < 0) first_loss = lock_losses[j].dump;
      end
      checks++;
      if (first_loss < 0) begin
        fail("the model predicts no loss of lock");
      end else begin
        longint pop_cycle;
        pop_cycle = popped[first_loss].cycle - origin;
        checks++;
        if (longint'(popped[first_loss].dump.sample_index) > bound_index)
          fail($sformatf("first loss at sample %0d, past the bound %0d", popped[first_loss].dump.sample_index,
                         bound_index));
        checks++;
        if (irq_seen < pop_cycle || irq_seen > pop_cycle + LOCK_SERVICE_CYCLES)
          fail($sformatf("o_irq at cycle %0d, the deciding dump was popped at cycle %0d", irq_seen, pop_cycle));
      end

      // Compare the status words with the model
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        bit [31:0] lock_sum, cn0_sum;
        read_lock_flags(ch, carrier, code);
        read_indexed("LOOP_CH_LOCK_SUM", ch, lock_sum);
        read_indexed("LOOP_CH_CN0_SUM", ch, cn0_sum);
        $display("[%0d] channel %0d: %0d and %0d windows, LOCK_SUM %0d (model %0d), CN0_SUM %0d (model %0d), flags %0d%0d (model %0d%0d)",
                 now(), ch, lock_model[ch].lock_windows, lock_model[ch].cn0_windows, $signed(lock_sum), lock_model[ch].lock_sum,
                 cn0_sum, lock_model[ch].cn0_sum, carrier, code, lock_model[ch].carrier_lock, lock_model[ch].code_lock);
        checks++;
        if (lock_model[ch].lock_windows == 0 || lock_model[ch].cn0_windows == 0)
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
