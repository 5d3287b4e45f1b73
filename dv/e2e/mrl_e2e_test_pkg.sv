// End-to-end tests

`timescale 1ns / 1ps

package mrl_e2e_test_pkg;
  import mrl_pkg::*;
  import mrl_signal_pkg::*;
  import mrl_apb_pkg::*;
  import mrl_reg_pkg::*;
  import mrl_e2e_obs_pkg::*;
  import mrl_e2e_env_pkg::*;

  class mrl_e2e_test extends mrl_e2e_env;
    // First bit edge of every satellite in the cold start, in samples after sample 0
    longint edge_plan = 64'd17 * SAMPLES_PER_MS;
    real run_ms = 58.0;

    function new(virtual mrl_e2e_if top_pins, virtual mrl_apb_if apb_pins, bit [63:0] seed);
      super.new(top_pins, apb_pins, seed);
    endfunction

    task run(string name);
      case (name)
        "cold_start": test_cold_start();
        "reconfigure": test_reconfigure();
        "reset": test_reset();
        "restart": test_restart();
        default: $display("FAIL e2e.%s: no such test", name);
      endcase
    endtask

    // Draw distinct PRNs
    function void draw_prns(int count, ref int prns[$]);
      while (prns.size() < count) begin
        int prn;
        bit seen;
        prn = rng.range(1, 32);
        seen = 0;
        foreach (prns[k]) if (prns[k] == prn) seen = 1;
        if (!seen) prns.push_back(prn);
      end
    endfunction

    // Place a satellite so that a bit edge falls on the given sample, with a sign change there
    function void add_placed_satellite(int prn, real cn0, real doppler, longint edge_sample);
      real rate, code_phase;
      mrl_satellite satellite;
      rate = (CHIP_RATE_HZ + doppler / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
      code_phase = real'(CODE_LENGTH * MS_PER_BIT) - real'(edge_sample) * rate;
      add_satellite(prn, cn0, doppler, code_phase);
      satellite = rf.satellites[rf.satellites.size()-1];
      satellite.data_bits[1] = -satellite.data_bits[0];
    endfunction

    // Cold start from a snapshot to data bits

    task test_cold_start();
      int present[$], prns[$];
      bit [31:0] mask, status, word;
      longint start_cycle, done_cycle, search_cycles;
      acq_entry_t entries[int];
      int bits_channel[$], bits_sign[$];
      longint bits_end[$];
      longint track_start[NUM_CHANNELS];
      longint align_index[NUM_CHANNELS];
      int polarity[NUM_CHANNELS];
      bit [31:0] record[$];
      bit complete;
      longint epoch_index;
      bit epoch_armed;
      int satellites;

      begin_test("cold_start");
      satellites = 5;

      // Draw the sky: 5 satellites and 2 absent PRNs in the mask
      draw_prns(satellites + 2, prns);
      for (int s = 0; s < satellites; s++) begin
        real cn0, doppler;
        cn0 = 47.0 + 3.0 * rng.uniform();
        doppler = -5000.0 + 10000.0 * rng.uniform();
        add_placed_satellite(prns[s], cn0, doppler, edge_plan + longint'(rng.below(SAMPLES_PER_MS)));
        $display("  e2e.cold_start: PRN %0d at %.1f dB-Hz, %.1f Hz, code phase %.2f chips", prns[s],
                 cn0, doppler, rf.satellites[s].code_phase_chips);
      end
      mask = 0;
      foreach (prns[k]) mask[prns[k]-1] = 1;
      cold_boot();

      // Search from a fresh snapshot
      configure_search(mask, 1);
      start_search(start_cycle);
      wait_search(64'd3_000_000, done_cycle);
      check(done_cycle >= 0, "search did not finish");
      search_cycles = done_cycle - start_cycle;
      rd("ACQ_STATUS", status);
      $display("  e2e.cold_start: search of %0d PRNs took %0d cycles (%.2f ms), status 0x%08h",
               prns.size(), search_cycles, real'(search_cycles) / 81840.0, status);
      check(get("ACQ_STATUS_BUSY", status) == 0 && get("ACQ_STATUS_ABORTED", status) == 0 &&
            get("ACQ_STATUS_CAPTURE_ERROR", status) == 0, "search status flags");
      check(get("ACQ_STATUS_DETECTED_COUNT", status) == satellites,
            $sformatf("detected count %0d", get("ACQ_STATUS_DETECTED_COUNT", status)));

      // Score every entry against the generator
      foreach (prns[k]) begin
        acq_entry_t entry;
        read_entry(prns[k], entry);
        entries[prns[k]] = entry;
        if (k < satellites) begin
          real code_error, frequency_error;
          code_error = wrap(real'(entry.code_phase) - expected_code_phase(k, entry.start_index), 2048.0);
          frequency_error = (real'(entry.frequency) - doppler_units(k)) / NCO_UNITS_PER_HZ;
          $display("  e2e.cold_start: PRN %0d found %0b%0b%0b%0b, code %0d (error %.2f samples), frequency error %.1f Hz, peak %0d / %0d, exponent %0d",
                   prns[k], entry.valid, entry.detected, entry.refined, entry.xcorr, entry.code_phase,
                   code_error, frequency_error, entry.peak, entry.second_peak, entry.exponent);
          check(entry.valid && entry.detected && entry.refined && !entry.xcorr,
                $sformatf("PRN %0d not detected", prns[k]));
          check(code_error <= 1.0 && code_error >= -1.0,
                $sformatf("PRN %0d code phase error %.2f samples", prns[k], code_error));
          check(frequency_error <= 250.0 && frequency_error >= -250.0,
                $sformatf("PRN %0d frequency error %.1f Hz", prns[k], frequency_error));
        end else begin
          $display("  e2e.cold_start: absent PRN %0d flags %0b%0b%0b%0b, peak %0d / %0d, exponent %0d", prns[k],
                   entry.valid, entry.detected, entry.refined, entry.xcorr, entry.peak,
                   entry.second_peak, entry.exponent);
          check(entry.valid && !entry.detected, $sformatf("absent PRN %0d detected", prns[k]));
        end
      end

      // Hand every detected satellite to channel s
      for (int s = 0; s < satellites; s++) begin
        bit accepted;
        int refusal;
        if (!entries[prns[s]].detected) continue;
        request_handover(prns[s], s, int'(SPACING_HALF), 0, accepted, refusal);
        check(accepted, $sformatf("handover of PRN %0d refused with %0d", prns[s], refusal));
        channel_satellite[s] = s;
      end
      for (int s = 0; s < satellites; s++) begin
        int outcome;
        if (channel_satellite[s] < 0) continue;
        wait_handover(s, 12.0, outcome);
        check(outcome == int'(regs.value("HO_OUTCOME_DONE")),
              $sformatf("handover to channel %0d ended with outcome %0d", s, outcome));
      end
      rd("INT_STATUS", status);
      check((status & 32'(regs.value("INT_HANDOVER_DONE_MASK"))) != 0, "HANDOVER_DONE not set");
      check((status & 32'(regs.value("INT_HANDOVER_FAILED_MASK"))) == 0, "HANDOVER_FAILED set");

      // Check the start commands and the switch to track against the truth
      foreach (track_start[ch]) begin
        track_start[ch] = -1;
        align_index[ch] = -1;
      end
      foreach (commands[k]) begin
        int ch;
        real chips, phase_error;
        ch = int'(commands[k].command.channel);
        if (!commands[k].from_handover || commands[k].command.op != CMD_START) continue;
        chips = chips_at(channel_satellite[ch], longint'(commands[k].command.start_index));
        phase_error = wrap(chips - real'(commands[k].command.code_phase) / 4294967296.0,
                           real'(CODE_LENGTH));
        $display("  e2e.cold_start: channel %0d started at sample %0d, code phase error %.3f chips",
                 ch, commands[k].command.start_index, phase_error);
        check(phase_error <= 0.1 && phase_error >= -0.1,
              $sformatf("channel %0d start code phase error %.3f chips", ch, phase_error));
      end
      foreach (updates[k]) begin
        int ch;
        real error_hz;
        ch = int'(updates[k].update.channel);
        if (!updates[k].from_handover || updates[k].update.kind != UPD_TRACK) continue;
        track_start[ch] = longint'(updates[k].update.apply_index);
        error_hz = (real'(updates[k].update.carrier_step) - doppler_units(channel_satellite[ch])) /
                   NCO_UNITS_PER_HZ;
        $display("  e2e.cold_start: channel %0d in track from sample %0d (%.2f ms), handover frequency error %.2f Hz",
                 ch, track_start[ch], real'(track_start[ch]) / real'(SAMPLES_PER_MS), error_hz);
        check(error_hz <= 20.0 && error_hz >= -20.0,
              $sformatf("channel %0d handover frequency error %.2f Hz", ch, error_hz));
      end

      // Track, popping data bits every half millisecond
      epoch_index = longint'((run_ms - 2.0) * real'(SAMPLES_PER_MS));
      epoch_armed = 0;
      while (strobes < longint'(run_ms * real'(SAMPLES_PER_MS))) begin
        wait_ms(0.5);
        if (!epoch_armed && strobes > epoch_index - 10000) begin
          take_oneshot(epoch_index);
          epoch_armed = 1;
        end
        forever begin
          bit [31:0] low, high;
          rd("LOOP_BIT_FIFO_POP", word);
          if (!get("LOOP_BIT_FIFO_POP_VALID", word)) break;
          rd("LOOP_BIT_FIFO_INDEX_LO", low);
          rd("LOOP_BIT_FIFO_INDEX_HI", high);
          bits_channel.push_back(int'(get("LOOP_BIT_FIFO_POP_CHANNEL", word)));
          bits_sign.push_back(int'(get("LOOP_BIT_FIFO_POP_SIGN", word)));
          bits_end.push_back(longint'({high, low}));
          $display("  e2e.cold_start: bit from channel %0d, sign %0d, end sample %0d",
                   bits_channel[$], bits_sign[$], bits_end[$]);
        end
      end

      // Time to bit sync from the alignment updates
      foreach (updates[k])
        if (!updates[k].from_handover && updates[k].update.kind == UPD_ALIGN &&
            align_index[updates[k].update.channel] < 0) begin
          align_index[updates[k].update.channel] = longint'(updates[k].update.apply_index);
          $display("  e2e.cold_start: channel %0d aligned from the dump ending at sample %0d, offset %0d",
                   updates[k].update.channel, longint'(updates[k].update.apply_index) - UPDATE_DELAY_SAMPLES,
                   updates[k].update.ms_offset);
        end
      for (int ch = 0; ch < satellites; ch++) begin
        if (channel_satellite[ch] < 0) continue;
        check(align_index[ch] >= 0, $sformatf("channel %0d never reached bit sync", ch));
        if (align_index[ch] >= 0)
          $display("  e2e.cold_start: channel %0d bit sync %.2f ms after the switch to track (first edge in track at sample %0d)",
                   ch, real'(align_index[ch] - track_start[ch]) / real'(SAMPLES_PER_MS),
                   sample_reaching(channel_satellite[ch], real'(CODE_LENGTH * MS_PER_BIT)));
      end

      // Score the epoch record against the truth, which also gives each channel's Costas sign
      read_record(20000, record, complete);
      check(complete, "no record for the epoch");
      foreach (polarity[ch]) polarity[ch] = 0;
      if (complete)
        for (int ch = 0; ch < satellites; ch++) begin
          int base, s, state_word, code_word, cycles_word, phase_word;
          bit [31:0] state;
          real code_position, truth, code_error, carrier, residual, half_cycle_error;
          longint next_sample;
          s = channel_satellite[ch];
          if (s < 0) continue;
          base = int'(regs.indexed("REC_CHANNEL", ch));
          state_word = base + int'(regs.value("REC_CH_STATE"));
          code_word = base + int'(regs.value("REC_CH_CODE_PHASE"));
          cycles_word = base + int'(regs.value("REC_CH_CARRIER_CYCLES"));
          phase_word = base + int'(regs.value("REC_CH_CARRIER_PHASE"));
          state = record[state_word];
          next_sample = epoch_index + 1;
          code_position = real'(get("REC_CH_STATE_CHIP", state)) +
                          real'(record[code_word]) / 4294967296.0;
          truth = chips_at(s, next_sample);
          code_error = wrap(code_position - truth, real'(CODE_LENGTH));
          carrier = real'($signed(record[cycles_word])) +
                    real'(record[phase_word]) / 4294967296.0;
          residual = rf.satellites[s].carrier_phase_cycles + real'(gen_base) / 4.0 +
                     rf.satellites[s].doppler_hz * real'(next_sample + gen_base) / SAMPLE_RATE_HZ -
                     0.0625 - carrier;
          residual = wrap(residual, 1.0);
          polarity[ch] = ($cos(TWO_PI * residual) >= 0.0) ? 1 : -1;
          half_cycle_error = wrap(residual, 0.5);
          $display("  e2e.cold_start: channel %0d at the epoch: mode %0d, bit synced %0d, locks %0d%0d, ms in bit %0d (truth %0d), code error %.3f chips, carrier phase error %.3f cycles, polarity %0d",
                   ch, get("REC_CH_STATE_MODE", state), get("REC_CH_STATE_BIT_SYNCED", state),
                   get("REC_CH_STATE_CODE_LOCK", state), get("REC_CH_STATE_CARRIER_LOCK", state),
                   get("REC_CH_STATE_MS_IN_BIT", state),
                   int'($floor(truth / real'(CODE_LENGTH))) % MS_PER_BIT, code_error,
                   half_cycle_error, polarity[ch]);
          check(get("REC_CH_STATE_MODE", state) == MODE_TRACK &&
                get("REC_CH_STATE_BIT_SYNCED", state) == 1,
                $sformatf("channel %0d not in track with bit sync at the epoch", ch));
          check(code_error <= 0.15 && code_error >= -0.15,
                $sformatf("channel %0d code error %.3f chips", ch, code_error));
          check(half_cycle_error <= 0.15 && half_cycle_error >= -0.15,
                $sformatf("channel %0d carrier phase error %.3f cycles", ch, half_cycle_error));
          check(get("REC_CH_STATE_MS_IN_BIT", state) ==
                32'(int'($floor(truth / real'(CODE_LENGTH))) % MS_PER_BIT),
                $sformatf("channel %0d ms in bit", ch));
        end

      // Score the data bits: end sample on the generator's bit edge and sign through the Costas sign
      for (int ch = 0; ch < satellites; ch++) begin
        int count;
        count = 0;
        foreach (bits_channel[k]) if (bits_channel[k] == ch) count++;
        if (channel_satellite[ch] >= 0)
          check(count >= 1, $sformatf("no data bit from channel %0d", ch));
      end
      foreach (bits_channel[k]) begin
        int ch, s, bit_number, value;
        real chips;
        longint edge_number, expected_end;
        ch = bits_channel[k];
        s = (ch < NUM_CHANNELS) ? channel_satellite[ch] : -1;
        if (s < 0) begin
          fail($sformatf("data bit from channel %0d, which has no satellite", ch));
          continue;
        end
        chips = chips_at(s, bits_end[k]);
        edge_number = longint'($floor(chips / real'(CODE_LENGTH * MS_PER_BIT) + 0.5));
        expected_end = sample_reaching(s, real'(edge_number * CODE_LENGTH * MS_PER_BIT)) - 1;
        bit_number = int'((edge_number - 1) % rf.satellites[s].data_bits.size());
        value = rf.satellites[s].data_bits[bit_number];
        check(bits_end[k] >= expected_end - 1 && bits_end[k] <= expected_end + 1,
              $sformatf("channel %0d bit ends at sample %0d, generator edge after %0d", ch,
                        bits_end[k], expected_end));
        check(polarity[ch] != 0 && bits_sign[k] == ((value * polarity[ch]) < 0),
              $sformatf("channel %0d bit %0d sign %0d, generator bit %0d, polarity %0d", ch,
                        bit_number, bits_sign[k], value, polarity[ch]));
      end
      $display("  e2e.cold_start: %0d data bits scored, %0d samples of signal", bits_channel.size(),
               strobes);
      end_test();
    endtask

    // Shared pieces of the traffic tests

    function void draw_sky(int count, bit place_edges, longint edge_first);
      int prns[$];
      draw_prns(count, prns);
      for (int s = 0; s < count; s++) begin
        real cn0, doppler;
        cn0 = 47.0 + 3.0 * rng.uniform();
        doppler = -5000.0 + 10000.0 * rng.uniform();
        if (place_edges)
          add_placed_satellite(prns[s], cn0, doppler, edge_first + longint'(rng.below(SAMPLES_PER_MS)));
        else
          add_satellite(prns[s], cn0, doppler, real'(CODE_LENGTH * MS_PER_BIT) * rng.uniform());
        $display("  e2e.%s: PRN %0d at %.1f dB-Hz, %.1f Hz", test_name, prns[s], cn0, doppler);
      end
    endfunction

    function bit [NUM_CHANNELS-1:0] range_mask(int first, int last);
      bit [NUM_CHANNELS-1:0] mask;
      mask = 0;
      for (int ch = first; ch <= last; ch++) mask[ch] = 1;
      return mask;
    endfunction

    task start_on_satellites(int first, int last, output longint latest_start);
      longint start_index;
      latest_start = 0;
      for (int ch = first; ch <= last; ch++) begin
        firmware_start(ch, ch, strobes + 400, int'(SPACING_HALF), 0, start_index);
        if (start_index > latest_start) latest_start = start_index;
      end
    endtask

    // Every watched channel must keep both lock flags and no loss-of-lock bit
    task check_locks(bit [NUM_CHANNELS-1:0] watched, string when);
      bit [NUM_CHANNELS-1:0] locked, lost;
      read_locks(watched, locked, lost);
      check((locked & watched) == watched,
            $sformatf("%s: lock flags 0x%04h on watched channels 0x%04h", when, locked & watched, watched));
      if ((locked & watched) != watched && lock_reports < 2) begin
        lock_reports++;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) if (watched[ch]) print_loop_status(ch);
      end
      check((lost & watched) == 0, $sformatf("%s: CH_LOCK_LOST 0x%04h", when, lost & watched));
    endtask

    int lock_reports;
    bit trace_locks = $test$plusargs("trace_locks");

    task print_loop_status(int ch);
      bit [31:0] status, lock_sum, cn0_sum, prompt_i, prompt_q, carrier;
      rd_at(regs.indexed("LOOP_CH_STATUS", ch), status);
      rd_at(regs.indexed("LOOP_CH_LOCK_SUM", ch), lock_sum);
      rd_at(regs.indexed("LOOP_CH_CN0_SUM", ch), cn0_sum);
      rd_at(regs.indexed("LOOP_CH_PROMPT_I", ch), prompt_i);
      rd_at(regs.indexed("LOOP_CH_PROMPT_Q", ch), prompt_q);
      rd_at(regs.indexed("LOOP_CH_CARRIER_STEP", ch), carrier);
      $display("  e2e.%s: channel %0d loop status 0x%08h, lock sum %0d, C/N0 sum %0d, prompt %0d %0d, carrier error %.1f Hz",
               test_name, ch, status, $signed(lock_sum), cn0_sum, $signed(prompt_i), $signed(prompt_q),
               channel_satellite[ch] < 0 ? 0.0 :
               (real'($signed(carrier)) - doppler_units(channel_satellite[ch])) / NCO_UNITS_PER_HZ);
    endtask

    // Spend time in traffic, checking the locks of the watched channels every millisecond
    task run_watched(real ms, bit [NUM_CHANNELS-1:0] watched, string when);
      longint stop;
      stop = strobes + longint'(ms * real'(SAMPLES_PER_MS));
      while (strobes < stop) begin
        wait_ms(1.0);
        check_locks(watched, when);
      end
    endtask

    // Sample index at which the last firmware command of this op to this channel applied
    function longint applied_at(int ch, ch_cmd_op_e op);
      longint index;
      index = -1;
      foreach (commands[k])
        if (!commands[k].from_handover && commands[k].command.op == op &&
            int'(commands[k].command.channel) == ch)
          index = commands[k].apply_index;
      return index;
    endfunction

    task wait_status_field(int ch, string name, int value, real limit_ms, output bit seen);
      bit [31:0] status;
      longint stop;
      stop = strobes + longint'(limit_ms * real'(SAMPLES_PER_MS));
      seen = 0;
      forever begin
        channel_status(ch, status);
        seen = (get(name, status) == value);
        if (seen || strobes >= stop) return;
        wait_cycles(200);
      end
    endtask

    // Search one PRN during traffic and hand it to a channel
    task search_and_hand(int satellite, int ch, int spacing, int profile, bit wait_done,
                         output int outcome);
      longint start_cycle, done_cycle;
      bit accepted;
      int refusal;
      acq_entry_t entry;
      outcome = -1;
      configure_search(32'h1 << (rf.satellites[satellite].prn - 1), 1);
      start_search(start_cycle);
      wait_search(64'd600_000, done_cycle);
      check(done_cycle >= 0, "search did not finish");
      read_entry(rf.satellites[satellite].prn, entry);
      check(entry.detected && entry.refined, $sformatf("PRN %0d not detected in traffic",
                                                       rf.satellites[satellite].prn));
      $display("  e2e.%s: PRN %0d searched in %0d cycles, frequency error %.1f Hz", test_name,
               rf.satellites[satellite].prn, done_cycle - start_cycle,
               (real'(entry.frequency) - doppler_units(satellite)) / NCO_UNITS_PER_HZ);
      request_handover(rf.satellites[satellite].prn, ch, spacing, profile, accepted, refusal);
      check(accepted, $sformatf("handover to channel %0d refused with %0d", ch, refusal));
      channel_satellite[ch] = satellite;
      if (accepted && wait_done) wait_handover(ch, 10.0, outcome);
    endtask

    // Use case 5: reconfigure one channel and the PPS offset while the others track

    longint pps_edges[$];

    task watch_pps();
      bit previous;
      previous = 0;
      forever begin
        @(posedge pins.clk);
        if (pins.pps === 1'b1 && !previous) pps_edges.push_back(bench_cycle);
        previous = (pins.pps === 1'b1);
      end
    endtask

    task test_reconfigure();
      localparam int VICTIM = 5;
      localparam longint PPS_PERIOD = 200_000;
      localparam longint PPS_SHIFT = 700;
      bit [NUM_CHANNELS-1:0] watched;
      longint latest_start, idle_index, watch_end, edge_count, profile_deadline;
      bit [31:0] status;
      bit seen;
      int outcome, stretched;

      begin_test("reconfigure");
      draw_sky(6, 0, 0);
      cold_boot();
      fork
        watch_pps();
      join_none

      // Run PPS at a short period so that several edges fall in the run
      wr("PPS_WIDTH", 1000);
      wr("PPS_GUARD", 100);
      wr("PPS_PERIOD_LO", 32'(PPS_PERIOD << 16));
      wr("PPS_PERIOD_HI", 32'(PPS_PERIOD >> 16));
      wr("PPS_START_LO", 32'(dut_cycle() + 20_000));
      wr("PPS_START_HI", 0);
      wr("PPS_CONTROL", field("PPS_CONTROL_ENABLE", 1));

      // Six channels in track, then wait for lock
      start_on_satellites(0, 5, latest_start);
      wait_ms(22.0);
      watched = range_mask(0, 5);
      check_locks(watched, "before the changes");
      watched[VICTIM] = 0;

      // Profile and spacing of the victim. A bit-synced channel takes the profile at its next bit
      // edge, up to 20 ms later, so the PPS change runs while the profile waits.
      wr("CMD_CONFIG", field("CMD_CONFIG_MODE", MODE_TRACK) | field("CMD_CONFIG_PROFILE", 1) |
                       field("CMD_CONFIG_SPACING", SPACING_QUARTER));
      issue(VICTIM, int'(CMD_PROFILE), seen);
      check(!seen, "profile command refused");
      profile_deadline = strobes + 21 * SAMPLES_PER_MS;
      wait_cycles(20);
      issue(VICTIM, int'(CMD_SPACING), seen);
      check(!seen, "spacing command refused");
      wait_status_field(VICTIM, "CH_STATUS_SPACING", int'(SPACING_QUARTER), 2.0, seen);
      check(seen, "spacing of the victim did not change");
      run_watched(1.0, watched, "after the spacing change");

      // PPS offset commit in the middle of a period
      edge_count = pps_edges.size();
      wr("PPS_OFFSET_LO", 32'(PPS_SHIFT << 16));
      wr("PPS_OFFSET_HI", 0);
      run_watched(6.0, watched, "after the PPS offset");
      stretched = 0;
      for (int k = 1; k < pps_edges.size(); k++) begin
        longint interval;
        interval = pps_edges[k] - pps_edges[k-1];
        if (interval == PPS_PERIOD + PPS_SHIFT) stretched++;
        else check(interval == PPS_PERIOD, $sformatf("PPS interval %0d cycles", interval));
      end
      $display("  e2e.reconfigure: %0d PPS edges, %0d interval stretched by the offset",
               pps_edges.size(), stretched);
      check(stretched == 1 && pps_edges.size() > edge_count + 1, "PPS offset not applied once");

      wait_status_field(VICTIM, "CH_STATUS_PROFILE", 1,
                        real'(profile_deadline - strobes) / real'(SAMPLES_PER_MS), seen);
      check(seen, "profile of the victim did not change");
      run_watched(1.0, watched, "after the profile change");

      // Idle the victim, then hand it over again from a search made in traffic
      idle_channel(VICTIM);
      wait_status_field(VICTIM, "CH_STATUS_MODE", int'(MODE_IDLE), 1.0, seen);
      check(seen, "victim did not go idle");
      idle_index = applied_at(VICTIM, CMD_IDLE);
      check(idle_index > 0 && last_visit[VICTIM] == idle_index - 1,
            $sformatf("victim visited up to %0d, idle applied at %0d", last_visit[VICTIM], idle_index));
      search_and_hand(VICTIM, VICTIM, int'(SPACING_HALF), 0, 1, outcome);
      check(outcome == int'(regs.value("HO_OUTCOME_DONE")), $sformatf("re-hand outcome %0d", outcome));
      run_watched(2.0, watched, "after the re-hand");
      channel_status(VICTIM, status);
      check(get("CH_STATUS_MODE", status) == MODE_TRACK, "victim not in track after the re-hand");
      check(last_visit[VICTIM] >= strobes - 40, "victim not visited after the re-hand");

      // Every other channel saw every sample from its start on
      watch_end = strobes - 40;
      check_unbroken(watched, latest_start, watch_end);
      for (int ch = 0; ch < NUM_CHANNELS; ch++)
        if (!watched[ch] && ch != VICTIM) check(visit_count[ch] == 0, $sformatf("idle channel %0d visited", ch));
      $display("  e2e.reconfigure: channels 0 to 4 unbroken from sample %0d to %0d", latest_start, watch_end);
      end_test();
    endtask

    // Reset in mid-search and in mid-handover with channels tracking

    task check_first_cycle();
      apb_transfer_t item;
      bit [31:0] value;
      item = '{write: 0, address: regs.address("ID"), strobe: 4'h0, default: 0};
      apb.transfer(item);
      check(item.setup_cycle - release_cycle == 0,
            $sformatf("APB setup in cycle %0d after reset", item.setup_cycle - release_cycle));
      check(!item.error && item.wait_states == 1 && item.data == 32'(regs.value("ID_VALUE")),
            $sformatf("ID read in the first cycle: 0x%08h, error %0b", item.data, item.error));
      wait_cycles(4);
      check(first_bb_index == 0 && first_bb_cycle - release_cycle == FE_LATENCY,
            $sformatf("first baseband strobe: index %0d in cycle %0d", first_bb_index,
                      first_bb_cycle - release_cycle));
    endtask

    task check_reset_values(string when);
      bit [31:0] value;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        channel_status(ch, value);
        check(value == 0, $sformatf("%s: CH_STATUS_%0d 0x%08h", when, ch, value));
        rd_at(ho_status_address(ch), value);
        check(value == 0, $sformatf("%s: HO_CH_STATUS_%0d 0x%08h", when, ch, value));
      end
      foreach (reset_names[k]) begin
        rd(reset_names[k], value);
        check(value == 0, $sformatf("%s: %s 0x%08h", when, reset_names[k], value));
      end

      // Check the live refusal, which names the invalid entry of PRN 1 after a reset
      rd("HO_STATUS", value);
      check(get("HO_STATUS_START_BUSY", value) == 0 &&
            get("HO_STATUS_REFUSAL", value) == 32'(regs.value("REFUSE_NOT_DETECTED")),
            $sformatf("%s: HO_STATUS 0x%08h", when, value));
    endtask

    string reset_names[] = '{"ACQ_STATUS", "INT_STATUS", "CH_BUSY", "CH_LOCK_LOST",
                             "LOOP_BIT_FIFO_STATUS", "MEAS_LEVEL", "EPOCH_SEQUENCE", "PPS_STATUS"};

    task reset_in_traffic(string when);
      reset_dut(3);
      check_first_cycle();
      check_reset_values(when);
      foreach (channel_satellite[ch]) channel_satellite[ch] = -1;
      wait_ms(0.5);
      foreach (visit_count[ch]) check(visit_count[ch] == 0, $sformatf("%s: channel %0d visited", when, ch));
      set_front_end();
      program_loops();
    endtask

    task test_reset();
      longint latest_start, start_cycle;
      bit [31:0] status;
      int outcome;
      bit accepted;
      int refusal;

      begin_test("reset");
      draw_sky(4, 0, 0);
      cold_boot();

      // Reset while a search runs and three channels track
      start_on_satellites(0, 2, latest_start);
      wait_ms(3.0);
      configure_search(32'h1 << (rf.satellites[3].prn - 1), 1);
      start_search(start_cycle);
      wait_ms(1.6);
      rd("ACQ_STATUS", status);
      check(get("ACQ_STATUS_PHASE", status) == 2, $sformatf("search phase %0d before the reset",
                                                           get("ACQ_STATUS_PHASE", status)));
      reset_in_traffic("after the reset in mid-search");
      $display("  e2e.reset: reset in mid-search done");

      // Reset while a handover collects its prompt sums
      start_on_satellites(0, 2, latest_start);
      search_and_hand(3, 3, int'(SPACING_HALF), 0, 0, outcome);
      wait_ms(2.5);
      rd_at(ho_status_address(3), status);
      check(get("HO_CH_STATUS_STATE", status) == 2,
            $sformatf("handover state %0d before the reset", get("HO_CH_STATUS_STATE", status)));
      reset_in_traffic("after the reset in mid-handover");
      $display("  e2e.reset: reset in mid-handover done");

      // The block must work as after a cold start
      start_on_satellites(0, 2, latest_start);
      search_and_hand(3, 3, int'(SPACING_HALF), 0, 1, outcome);
      check(outcome == int'(regs.value("HO_OUTCOME_DONE")), $sformatf("handover outcome %0d", outcome));
      for (int step = 0; step < 8; step++) begin
        wait_ms(2.0);
        if (trace_locks) for (int ch = 0; ch < 3; ch++) print_loop_status(ch);
      end
      check_locks(range_mask(0, 2), "after the resets");
      check_unbroken(range_mask(0, 3), strobes - 2 * SAMPLES_PER_MS, strobes - 40);
      check_unbroken(range_mask(0, 2), latest_start, strobes - 40);
      end_test();
    endtask

    // Firmware restarts, one at a time, while the other channels track

    task test_restart();
      localparam int VICTIM = 5;
      bit [NUM_CHANNELS-1:0] watched;
      longint latest_start, start_cycle, done_cycle, idle_index;
      bit [31:0] status, level, word;
      bit [31:0] record[$];
      bit complete, seen;
      int valid_entries;

      begin_test("restart");
      draw_sky(6, 1, 64'd5 * SAMPLES_PER_MS);
      cold_boot();
      start_on_satellites(0, 5, latest_start);
      wait_ms(22.0);
      watched = range_mask(0, 4);
      check_locks(range_mask(0, 5), "before the restarts");

      // Channel idle
      idle_channel(VICTIM);
      wait_status_field(VICTIM, "CH_STATUS_MODE", int'(MODE_IDLE), 1.0, seen);
      check(seen, "channel did not go idle");
      idle_index = applied_at(VICTIM, CMD_IDLE);
      check(idle_index > 0 && last_visit[VICTIM] == idle_index - 1,
            $sformatf("channel visited up to %0d, idle applied at %0d", last_visit[VICTIM], idle_index));
      run_watched(1.0, watched, "after the channel idle");

      // Acquisition abort in phase 1, then a new search that runs to its end
      configure_search(32'h0000_00FF, 1);
      start_search(start_cycle);
      wait_ms(2.5);
      rd("ACQ_STATUS", status);
      check(get("ACQ_STATUS_PHASE", status) == 2, "search not in phase 1 at the abort");
      wr("INT_ENABLE", regs.value("INT_ACQ_DONE_MASK"));
      wr("ACQ_CONTROL", field("ACQ_CONTROL_ABORT", 1));
      wait_search(64'd20_000, done_cycle);
      check(done_cycle >= 0, "no ACQ_DONE within 20,000 cycles of the abort");
      rd("ACQ_STATUS", status);
      check(get("ACQ_STATUS_ABORTED", status) == 1 && get("ACQ_STATUS_BUSY", status) == 0,
            $sformatf("status after the abort 0x%08h", status));
      valid_entries = 0;
      for (int prn = 1; prn <= 8; prn++) begin
        acq_entry_t entry;
        read_entry(prn, entry);
        valid_entries += entry.valid;
        check(!entry.refined, $sformatf("PRN %0d refined after an abort in phase 1", prn));
      end
      $display("  e2e.restart: abort left %0d valid entries of 8", valid_entries);
      check(valid_entries > 0 && valid_entries < 8, "abort did not stop the search part way");
      run_watched(1.0, watched, "after the abort");
      configure_search(32'h1 << (rf.satellites[0].prn - 1), 1);
      start_search(start_cycle);
      wait_search(64'd600_000, done_cycle);
      rd("ACQ_STATUS", status);
      check(done_cycle >= 0 && get("ACQ_STATUS_ABORTED", status) == 0 &&
            get("ACQ_STATUS_DETECTED_COUNT", status) == 1, "search after the abort");
      run_watched(1.0, watched, "after the second search");

      // Measurement FIFO flush between records
      take_oneshot(strobes + 200);
      read_record(4000, record, complete);
      check(complete && record[0][31], "first record");
      take_oneshot(strobes + 200);
      wait_ms(0.1);
      rd("MEAS_LEVEL", level);
      check(level == 32'(regs.value("REC_WORDS")), $sformatf("MEAS_LEVEL %0d before the flush", level));
      wr("MEAS_CONTROL", field("MEAS_CONTROL_FLUSH", 1));
      rd("MEAS_LEVEL", level);
      check(level == 0, $sformatf("MEAS_LEVEL %0d after the flush", level));
      rd("MEAS_DATA", word);
      check(word == 0, "pop after the flush returned data");
      take_oneshot(strobes + 200);
      read_record(4000, record, complete);
      check(complete && record[0][31] && get("REC_HEADER_SEQUENCE", record[0]) == 2,
            $sformatf("record after the flush, header 0x%08h", complete ? record[0] : 0));
      run_watched(1.0, watched, "after the measurement flush");

      // Data-bit FIFO flush once bits have been pushed
      while (strobes < 47 * SAMPLES_PER_MS) begin
        wait_ms(1.0);
        check_locks(watched, "before the bit flush");
      end
      rd("LOOP_BIT_FIFO_STATUS", level);
      $display("  e2e.restart: %0d data bits waiting at the flush", get("LOOP_BIT_FIFO_STATUS_LEVEL", level));
      check(get("LOOP_BIT_FIFO_STATUS_LEVEL", level) >= 1, "no data bit to flush");
      wr("LOOP_BIT_FIFO_FLUSH", 1);
      rd("LOOP_BIT_FIFO_STATUS", level);
      check(get("LOOP_BIT_FIFO_STATUS_LEVEL", level) == 0, "bit FIFO not empty after the flush");
      rd("LOOP_BIT_FIFO_POP", word);
      check(get("LOOP_BIT_FIFO_POP_VALID", word) == 0, "pop after the bit flush returned a bit");
      run_watched(1.0, watched, "after the bit flush");

      check_unbroken(watched, latest_start, strobes - 40);
      end_test();
    endtask
  endclass
endpackage
