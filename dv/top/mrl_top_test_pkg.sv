// Top-level tests

package mrl_top_test_pkg;
  import mrl_pkg::*;
  import mrl_signal_pkg::*;
  import mrl_model_pkg::*;
  import mrl_apb_pkg::*;
  import mrl_reg_pkg::*;
  import mrl_top_env_pkg::*;

  localparam bit [31:0] IF_STEP_4092 = 32'h4000_0000;
  localparam int PROFILE_DUMP_MS[NUM_PROFILES] = '{1, 2, 5, 20};

  class mrl_top_test extends mrl_top_env;
    string all_tests[$];
    longint begin_cycle;

    function new(virtual mrl_top_if top_pins, virtual mrl_apb_if apb_pins, bit [63:0] seed);
      super.new(top_pins, apb_pins, seed);
      all_tests = '{"registers", "measure", "visits", "epoch_spacing", "restart", "pps", "events", "event_reset",
                    "interrupts", "reset", "firmware_restart", "reconfigure", "front_end", "init_start",
                    "init_commit_busy", "pps_reenable", "handover_cmd_refusal", "data_bits_short",
                    "data_bits_long"};
      all_tests = {all_tests, "hold_reset", "counter_carry"};
      all_tests = {all_tests, "lock_lost", "lock_lost_defaults", "lock_lost_profiles"};
      all_tests = {all_tests, "reg_reset", "reg_readback", "reg_refusal", "reg_refusal_traffic", "reg_wait_states",
                   "reg_pps_commit_wait"};
      all_tests = {all_tests, "pps_commit_beside_pulse", "reset_strobe", "reset_read"};
    endfunction

    task run_named(string names);
      string name;
      int start;
      fork
        run();
      join_none
      if (names == "all") begin
        foreach (all_tests[k]) run_one(all_tests[k]);
        return;
      end

      // Run a comma separated list
      start = 0;
      for (int k = 0; k <= names.len(); k++) begin
        if (k == names.len() || names[k] == ",") begin
          run_one(names.substr(start, k - 1));
          start = k + 1;
        end
      end
    endtask

    task run_one(string name);
      test_name = name;
      errors = 0;
      checks = 0;
      begin_cycle = bench_cycle;
      $display("-- top.%s starts", name);
      case (name)
        "registers": test_registers();
        "measure": test_measure();
        "visits": test_visits();
        "epoch_spacing": test_epoch_spacing();
        "restart": test_restart();
        "pps": test_pps();
        "events": test_events();
        "event_reset": test_event_reset();
        "interrupts": test_interrupts();
        "reset": test_reset();
        "firmware_restart": test_firmware_restart();
        "reconfigure": test_reconfigure();
        "front_end": test_front_end();
        "init_start": test_init_start();
        "init_commit_busy": test_init_commit_busy();
        "pps_reenable": test_pps_reenable();
        "handover_cmd_refusal": test_handover_cmd_refusal();
        "hold_reset": test_hold_reset();
        "counter_carry": test_counter_carry();
        "lock_lost": test_lock_lost();
        "lock_lost_defaults": test_lock_lost_defaults();
        "lock_lost_profiles": test_lock_lost_profiles();
        "reg_reset": test_reg_reset();
        "reg_readback": test_reg_readback();
        "reg_refusal": test_reg_refusal();
        "reg_refusal_traffic": test_reg_refusal_traffic();
        "reg_wait_states": test_reg_wait_states();
        "reg_pps_commit_wait": test_reg_pps_commit_wait();
        "pps_commit_beside_pulse": test_pps_commit_beside_pulse();
        "reset_strobe": test_reset_strobe();
        "reset_read": test_reset_read();
        "data_bits_short": test_data_bits('{1, 2, 4, 5});
        "data_bits_long": test_data_bits('{10, 20, 2, 4});
        default: fail($sformatf("unknown test %s", name));
      endcase
      stream_on = 0;
      $display("-- top.%s: %0d checks, %0d visits, %0d records, %0d dumps, %0d loop updates (%0d align, %0d new rates), %0d commands, %0d cycles",
               name, checks, visits_checked, records_checked, dumps_checked, updates_taken, aligns_taken,
               rate_changes, commands_checked, bench_cycle - begin_cycle);
      commands_checked = 0;
      rate_changes = 0;
      visits_checked = 0;
      updates_taken = 0;
      aligns_taken = 0;
      records_checked = 0;
      dumps_checked = 0;
      finish_test();
    endtask

    // Common set-up

    // Reset, set the front end and the loop profiles, and start the sample stream
    task start_traffic(int satellites, sample_format_e format = FORMAT_REAL, bit band_limited = 0);
      reset_dut(4);
      rf.sample_number = 0;
      rf.satellites.delete();
      rf.band_limited = band_limited;
      rf.format = format;
      rf.if_hz = (format == FORMAT_REAL) ? 4.092e6 : 0.0;
      // Put each satellite's chip 0 a little after the channel starts are issued
      for (int s = 0; s < satellites; s++) begin
        real doppler, rate, phase;
        doppler = real'(rng.range(-4000, 4000));
        rate = (CHIP_RATE_HZ + doppler / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
        phase = real'(CODE_LENGTH) - real'(1500 + 150 * s) * rate;
        rf.add_satellite(s + 1, 45.0, doppler, phase);
      end
      set_front_end(format, format == FORMAT_REAL ? IF_STEP_4092 : 32'h0);
      program_profiles();
      stream_on = 1;
      wait_cycles(40);
    endtask

    task program_profiles();
      for (int p = 0; p < NUM_PROFILES; p++) begin
        bit error;
        apb.write(regs.indexed("LOOP_PROFILE_ORDER", p),
                  regs.put_field("LOOP_PROFILE_ORDER_PLL_ORDER", 2) |
                  regs.put_field("LOOP_PROFILE_ORDER_FLL_ORDER", 1) |
                  regs.put_field("LOOP_PROFILE_ORDER_DLL_ORDER", 1) |
                  regs.put_field("LOOP_PROFILE_ORDER_DUMP_MS", PROFILE_DUMP_MS[p]), error);
        if (error) fail("profile write refused");
        corr.dump_lengths[p] = PROFILE_DUMP_MS[p];
      end
      write_reg("LOOP_PROFILE_COMMIT", 1);
    endtask

    // Give every profile small PLL and DLL gains and commit them
    task close_loops();
      for (int p = 0; p < NUM_PROFILES; p++) begin
        bit error;
        apb.write(regs.indexed("LOOP_PROFILE_PLL_C0", p), regs.put_field("LOOP_COEF_MANT", 40) |
                  regs.put_field("LOOP_COEF_SHIFT", 10), error);
        apb.write(regs.indexed("LOOP_PROFILE_PLL_C1", p), regs.put_field("LOOP_COEF_MANT", 4) |
                  regs.put_field("LOOP_COEF_SHIFT", 14), error);
        apb.write(regs.indexed("LOOP_PROFILE_DLL_C0", p), regs.put_field("LOOP_COEF_MANT", 20) |
                  regs.put_field("LOOP_COEF_SHIFT", 10), error);
        apb.write(regs.indexed("LOOP_PROFILE_FLL_C1", p), regs.put_field("LOOP_COEF_MANT", 2) |
                  regs.put_field("LOOP_COEF_SHIFT", 14), error);
        if (error) fail("gain write refused");
      end
      write_reg("LOOP_PROFILE_COMMIT", 1);
    endtask

    // Start channels first..last, on the generated satellites where there is one
    task start_channels(int first, int last, int lead, output bit [63:0] last_start);
      bit refused;
      bit [63:0] applied, earliest;
      command_t command;
      last_start = 0;
      for (int ch = first; ch <= last; ch++) begin
        earliest = apply_index(now()) + 64'(lead) + 64'(rng.below(300));
        if (ch < rf.satellites.size()) command = matched_start(earliest, rf.satellites[ch]);
        else command = random_start(earliest, (ch % 12) + 1);
        issue(ch, command, refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", ch));
        hand_rates(ch, command);
        if (command.start_index > last_start) last_start = command.start_index;
      end
    endtask

    // Give the loop engine the rates the channel starts with
    task hand_rates(int ch, command_t command);
      write_reg("LOOP_INIT_CARRIER_STEP", command.carrier_step);
      write_reg("LOOP_INIT_CODE_STEP", command.code_step);
      write_reg("LOOP_INIT_COMMIT", regs.put_field("LOOP_INIT_COMMIT_CHANNEL", ch));
    endtask

    task idle_channel(int ch);
      command_t command;
      bit refused;
      bit [63:0] applied;
      command = '{op: CMD_IDLE, mode: MODE_IDLE, spacing: SPACING_HALF, default: 0};
      issue(ch, command, refused, applied);
      if (refused) fail($sformatf("idle of channel %0d refused", ch));
    endtask

    task wait_sample(bit [63:0] index);
      while (next_index <= index + 2) wait_cycles(1);
      wait_cycles(4);
    endtask

    // Wait until the record of an epoch on this sample is whole in the FIFO
    task wait_record(bit [63:0] index);
      wait_sample(index);
      wait_cycles(130);
    endtask

    // Arm the periodic schedule and tell the model
    task arm_periodic(bit [63:0] first_index, int period);
      bit refused;
      write_reg("EPOCH_PERIOD", period);
      timing.period = period;
      write_reg("EPOCH_FIRST_LO", first_index[31:0]);
      write_reg("EPOCH_FIRST_HI", first_index[63:32]);
      timing.first = first_index;
      regs.write("EPOCH_CONTROL", regs.put_field("EPOCH_CONTROL_PERIODIC", 1) |
                 regs.put_field("EPOCH_CONTROL_ONESHOT", timing.oneshot), refused);
      checks++;
      if (refused != timing.write_epoch_control(1, timing.oneshot, apply_index(last_access())))
        fail($sformatf("periodic arm at %0d: PSLVERR %b against the model", first_index, refused));
    endtask

    task arm_oneshot(bit [63:0] index, output bit refused);
      bit expected;
      write_reg("EPOCH_ONESHOT_LO", index[31:0]);
      write_reg("EPOCH_ONESHOT_HI", index[63:32]);
      timing.oneshot_index = index;
      regs.write("EPOCH_CONTROL", regs.put_field("EPOCH_CONTROL_PERIODIC", timing.periodic) |
                 regs.put_field("EPOCH_CONTROL_ONESHOT", 1), refused);
      expected = timing.write_epoch_control(timing.periodic, 1, apply_index(last_access()));
      checks++;
      if (refused != expected)
        fail($sformatf("one-shot arm at %0d: PSLVERR %b, model %b", index, refused, expected));
    endtask

    task stop_epochs();
      write_reg("EPOCH_CONTROL", 0);
      void'(timing.write_epoch_control(0, 0, 0));
    endtask

    // Compare every channel status register with the model
    task check_channel_status();
      bit [31:0] data;
      bit error;
      mrl_channel_model channel;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        channel = corr.channels[ch];
        apb.read(regs.indexed("CH_STATUS", ch), data, error);
        if (regs.get_field("CH_STATUS_BUSY", data)) continue;
        expect_equal($sformatf("CH_STATUS_%0d MODE", ch), regs.get_field("CH_STATUS_MODE", data),
                     channel.running() ? channel.mode : (channel.armed ? channel.armed_mode : MODE_IDLE));
        expect_equal($sformatf("CH_STATUS_%0d TAG", ch), regs.get_field("CH_STATUS_TAG", data), channel.tag);
        if (!channel.running()) continue;
        expect_equal($sformatf("CH_STATUS_%0d BIT_SYNCED", ch), regs.get_field("CH_STATUS_BIT_SYNCED", data),
                     channel.bit_synced);
        expect_equal($sformatf("CH_STATUS_%0d PROFILE", ch), regs.get_field("CH_STATUS_PROFILE", data),
                     channel.profile);
        expect_equal($sformatf("CH_STATUS_%0d SPACING", ch), regs.get_field("CH_STATUS_SPACING", data),
                     channel.spacing);
      end
    endtask

    // Read and check every whole record in the FIFO
    task drain_records(output int count);
      bit [31:0] level;
      bit [31:0] words[86];
      count = 0;
      read_reg("MEAS_LEVEL", level);
      while (level >= 86) begin
        read_record(words);
        if (taken.size() == 0) fail("record read with none expected");
        else void'(check_record(words, taken.pop_front()));
        level -= 86;
        count++;
      end
    endtask

    // Tests

    // Offsets, reset values, access rules and refusals
    task test_registers();
      bit [31:0] data;
      bit error;
      bit [11:0] refused_addresses[$];
      string read_only[$];
      string zero_reset[$];
      reset_dut(4);
      zero_reset = '{"SCRATCH", "INT_STATUS", "INT_ENABLE", "INT_PENDING", "FE_CONFIG", "FE_IF_STEP",
                     "FE_OVERRUN_COUNT", "EPOCH_CONTROL", "EPOCH_FIRST_LO", "EPOCH_FIRST_HI",
                     "EPOCH_ONESHOT_LO", "EPOCH_ONESHOT_HI", "EPOCH_SEQUENCE", "EPOCH_DROPPED",
                     "PPS_CONTROL", "PPS_STATUS", "PPS_START_LO", "PPS_START_HI", "PPS_OFFSET_LO",
                     "PPS_OFFSET_HI", "PPS_EDGE_LO", "PPS_EDGE_HI", "PPS_RESIDUAL", "EVENT_LEVEL",
                     "EVENT_CONTROL", "EVENT_MERGED", "EVENT_DROPPED", "CMD_SEED", "CMD_START_LO",
                     "CMD_START_HI", "CMD_CODE_PHASE", "CMD_CARRIER_STEP", "CMD_CARRIER_PHASE",
                     "CMD_CONFIG", "CH_BUSY", "CH_LATE_START", "CH_LOCK_LOST", "MEAS_LEVEL",
                     "MEAS_CONTROL", "MEAS_STATUS", "LOOP_BITSYNC_CONFIG", "LOOP_BIT_FIFO_STATUS"};

      // Check identification against the header
      read_expect("ID", 32'(regs.value("ID_VALUE")), "identification");
      read_expect("VERSION", 32'(regs.value("VERSION_VALUE")), "version");

      // Check reset values of the time, PPS and command registers
      read_expect("EPOCH_PERIOD", 32'(regs.value("EPOCH_PERIOD_RESET")));
      read_expect("PPS_WIDTH", 32'(regs.value("PPS_WIDTH_RESET")));
      read_expect("PPS_GUARD", 32'(regs.value("PPS_GUARD_RESET")));
      read_expect("PPS_PERIOD_LO", 32'(regs.value("PPS_PERIOD_LO_RESET")));
      read_expect("PPS_PERIOD_HI", 32'(regs.value("PPS_PERIOD_HI_RESET")));
      read_expect("CMD_CODE_STEP", 32'(regs.value("CMD_CODE_STEP_RESET")));
      read_expect("LOOP_LOCK_CONFIG", 32'(regs.value("LOOP_LOCK_CONFIG_RESET")));
      read_expect("LOOP_CN0_CONFIG", 32'(regs.value("LOOP_CN0_CONFIG_RESET")));
      read_expect("LOOP_LOSE_CONFIG", 32'(regs.value("LOOP_LOSE_CONFIG_RESET")));
      foreach (zero_reset[k]) read_expect(zero_reset[k], 0, "after reset");
      for (int p = 0; p < NUM_PROFILES; p++) begin
        apb.read(regs.indexed("LOOP_PROFILE_ORDER", p), data, error);
        expect_equal($sformatf("PROFILE%0d_ORDER after reset", p), {error, data},
                     regs.put_field("LOOP_PROFILE_ORDER_DUMP_MS", 1));
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        apb.read(regs.indexed("CH_STATUS", ch), data, error);
        expect_equal($sformatf("CH_STATUS_%0d after reset", ch), {error, data}, 0);
      end

      // Write and read back the scratch register
      write_expect("SCRATCH", 32'hA5C3_0F1E, 0);
      read_expect("SCRATCH", 32'hA5C3_0F1E);

      // Refuse sub-word writes and leave the register unchanged
      apb.write(regs.address("SCRATCH"), 32'h1111_2222, error, 4'b0011);
      expect_equal("sub-word write PSLVERR", error, 1);
      read_expect("SCRATCH", 32'hA5C3_0F1E, "after a refused sub-word write");

      // Refuse writes to read-only registers
      read_only = '{"ID", "VERSION", "INT_PENDING", "FE_OVERRUN_COUNT", "TIME_CYCLE_LO", "TIME_CYCLE_HI",
                    "TIME_SAMPLE_LO", "TIME_SAMPLE_HI", "EPOCH_SEQUENCE", "EPOCH_DROPPED",
                    "EPOCH_NEXT_LO", "EPOCH_NEXT_HI", "PPS_STATUS", "PPS_NEXT_FRAC", "PPS_NEXT_LO",
                    "PPS_NEXT_HI", "PPS_EDGE_LO", "PPS_EDGE_HI", "PPS_RESIDUAL", "EVENT_POP",
                    "EVENT_STAMP_LO", "EVENT_STAMP_HI", "EVENT_LEVEL", "EVENT_MERGED", "EVENT_DROPPED",
                    "CH_BUSY", "CH_STATUS_0", "MEAS_DATA", "MEAS_LEVEL", "MEAS_STATUS",
                    "LOOP_BIT_FIFO_POP", "LOOP_BIT_FIFO_STATUS", "ACQ_STATUS", "ACQ_RESULT_FLAGS"};
      foreach (read_only[k]) write_expect(read_only[k], 32'h0000_0001, 1, "(read-only)");
      read_expect("EVENT_LEVEL", 0, "after refused writes");

      // Refuse unmapped addresses and the reserved region
      refused_addresses = '{12'h00C, 12'h01C, 12'h03C, 12'h04C, 12'h0FC, 12'h138, 12'h13C, 12'h19C,
                            12'h1FC, 12'h230, 12'h23C, 12'h280, 12'h2FC, 12'h310, 12'h3FC, 12'h4B8,
                            12'h700, 12'h7FC, 12'hC80, 12'hD00, 12'hDFC, 12'hE00, 12'hFFC};
      foreach (refused_addresses[k]) begin
        apb.read(refused_addresses[k], data, error);
        expect_equal($sformatf("read 0x%03h PSLVERR", refused_addresses[k]), error, 1);
        expect_equal($sformatf("read 0x%03h data", refused_addresses[k]), data, 0);
        apb.write(refused_addresses[k], 32'hFFFF_FFFF, error);
        expect_equal($sformatf("write 0x%03h PSLVERR", refused_addresses[k]), error, 1);
      end
      read_expect("SCRATCH", 32'hA5C3_0F1E, "after refused accesses");

      // Read write-only registers as zero without an error
      read_expect("CMD_ISSUE", 0, "(write-only)");
      read_expect("LOOP_PROFILE_COMMIT", 0, "(write-only)");

      // Pop every FIFO while empty
      read_expect("MEAS_DATA", 0, "(empty pop)");
      read_expect("MEAS_LEVEL", 0, "after an empty pop");
      read_expect("EVENT_POP", 0, "(empty pop)");
      read_expect("EVENT_STAMP_LO", 0, "after an empty pop");
      read_reg("LOOP_BIT_FIFO_POP", data);
      expect_equal("empty bit pop VALID", regs.get_field("LOOP_BIT_FIFO_POP_VALID", data), 0);

      // Refuse bad command opcodes and starts to busy or running channels
      check_command_refusals();

      // Refuse bad epoch and PPS settings
      write_expect("EPOCH_PERIOD", 31, 1, "(below 32)");
      read_expect("EPOCH_PERIOD", 32'(regs.value("EPOCH_PERIOD_RESET")), "after a refused write");
      write_expect("EPOCH_PERIOD", 32, 0);
      write_expect("PPS_WIDTH", 0, 1, "(zero width)");
      write_expect("PPS_GUARD", 15, 1, "(guard below 16)");
      write_expect("PPS_GUARD", 16, 0);
      write_expect("PPS_OFFSET_LO", 32'h100, 0);
      write_expect("PPS_OFFSET_HI", 0, 1, "(offset commit while disabled)");

      // Read the 64-bit cycle counter and check the low word against the access cycle
      check_counter_reads();
    endtask

    task check_command_refusals();
      bit [31:0] data;
      bit error;
      bit [63:0] applied;
      command_t command;
      int bad_ops[3];
      bad_ops = '{0, 6, 7};
      foreach (bad_ops[k]) begin
        int op;
        op = bad_ops[k];
        regs.write("CMD_ISSUE", regs.put_field("CMD_ISSUE_OP", op), error);
        expect_equal($sformatf("CMD_ISSUE op %0d PSLVERR", op), error, 1);
      end

      // Without samples a command stays in its slot, so a second one must be refused
      stream_on = 0;
      wait_cycles(10);
      command = random_start(64'd1000, 3);
      issue(2, command, error, applied);
      expect_equal("START to an idle channel PSLVERR", error, 0);
      read_reg("CH_BUSY", data);
      expect_equal("CH_BUSY after START without samples", data, 32'h4);
      command.op = CMD_RATES;
      issue(2, command, error, applied);
      expect_equal("RATES to a busy slot PSLVERR", error, 1);
      idle_channel(2);
      read_reg("CH_BUSY", data);
      expect_equal("CH_BUSY after IDLE replaces START", data, 32'h4);

      // Let the IDLE apply, then start the channel and refuse a second START
      stream_on = 1;
      wait_cycles(40);
      read_reg("CH_BUSY", data);
      expect_equal("CH_BUSY once the slot has applied", data, 0);
      apb.read(regs.indexed("CH_STATUS", 2), data, error);
      expect_equal("channel 2 mode after IDLE", regs.get_field("CH_STATUS_MODE", data), 0);
      expect_equal("channel 2 tag after START replaced by IDLE", regs.get_field("CH_STATUS_TAG", data),
                   corr.channels[2].tag);
      command = random_start(apply_index(now()) + 20, 3);
      issue(2, command, error, applied);
      expect_equal("START to an idle channel PSLVERR", error, 0);
      wait_sample(command.start_index);
      issue(2, command, error, applied);
      expect_equal("START to a running channel PSLVERR", error, 1);
      idle_channel(2);
      wait_cycles(20);
    endtask

    task check_counter_reads();
      bit [31:0] low, high;
      bit error;
      longint w;
      regs.read("TIME_CYCLE_LO", low, error);
      w = last_access() - 1;
      expect_equal("TIME_CYCLE_LO in its first access cycle", low, w);
      wait_cycles(50);
      regs.read("TIME_CYCLE_HI", high, error);
      expect_equal("TIME_CYCLE_HI from the holding register", high, 0);
      regs.read("TIME_SAMPLE_LO", low, error);
      w = last_access() - 1;
      expect_equal("TIME_SAMPLE_LO in its first access cycle", low, apply_index(w - 1));
    endtask

    // Use case 1: 1,000 epochs checked bit-exactly on all 16 channels
    task test_measure();
      bit [63:0] last_start;
      int count, target_records, period;
      bit closed;
      closed = 0;
      target_records = 1000;
      start_traffic(MAX_SATELLITES);
      start_channels(0, NUM_CHANNELS - 1, 200, last_start);
      arm_periodic(last_start + 64'd500, 150);
      while (records_checked < target_records && errors < 50) begin
        drain_records(count);

        // Close the loops for the second half
        if (!closed && records_checked >= target_records / 2) begin
          close_loops();
          closed = 1;
          $display("   loop gains committed at sample %0d", next_index);
        end

        // Change the period now and then so the epochs fall at random spacing
        if (rng.below(8) == 0) begin
          period = rng.range(90, 400);
          write_reg("EPOCH_PERIOD", period);
          timing.period = period;
        end

        // Read the next epoch index and judge it in the cycle the low word took its value
        if (rng.below(16) == 0) begin
          bit [31:0] low, high;
          bit low_error, high_error;
          longint low_cycle;
          regs.read("EPOCH_NEXT_LO", low, low_error);
          low_cycle = last_access() - 1;
          regs.read("EPOCH_NEXT_HI", high, high_error);
          expect_equal("EPOCH_NEXT PSLVERR", low_error | high_error, 0);
          expect_equal("EPOCH_NEXT", {high, low},
                       low_cycle <= epoch_fall_cycle ? next_before_fall : timing.next_periodic);
        end
        if (rng.below(32) == 0) check_channel_status();
        if (records_checked % 100 == 0 && count > 0)
          $display("   %0d records checked, sample %0d", records_checked, next_index);
        wait_cycles(rng.range(10, 200));
      end
      stop_epochs();
      expect_equal("records checked", records_checked >= target_records, 1);
      expect_equal("epochs dropped", timing.dropped, 0);
    endtask

    // Every running channel sees every sample once while channels start, stop and start late
    task test_visits();
      bit [63:0] last_start, applied;
      bit refused;
      command_t command;
      start_traffic(4);
      start_channels(0, NUM_CHANNELS - 1, 100, last_start);
      wait_sample(last_start);
      for (int round = 0; round < 40; round++) begin
        int ch;
        ch = rng.below(NUM_CHANNELS);
        if (corr.channels[ch].running() || corr.channels[ch].armed) begin
          idle_channel(ch);
        end else begin
          // Start late now and then to exercise the late start path
          command = random_start(apply_index(now()) + (rng.below(4) == 0 ? -64'd50 : 64'(rng.range(5, 200))),
                                 ch + 1);
          issue(ch, command, refused, applied);
          if (refused && !corr.channels[ch].running()) fail($sformatf("start of channel %0d refused", ch));
        end
        wait_cycles(rng.range(20, 600));
      end
      wait_cycles(200);
      check_late_starts();
      expect_equal("visit errors", visit_errors, 0);
      checks++;
      if (visits_checked < 10000) fail($sformatf("only %0d visits observed", visits_checked));
    endtask

    task check_late_starts();
      bit [31:0] data;
      bit [15:0] expected;
      expected = 0;
      foreach (corr.channels[ch]) expected[ch] = corr.channels[ch].late_starts > 0;
      read_reg("CH_LATE_START", data);
      expect_equal("CH_LATE_START", data, expected);
      write_reg("CH_LATE_START", 32'hFFFF);
      read_expect("CH_LATE_START", 0, "after W1C");
    endtask

    // Epochs closer than the minimum spacing, a full FIFO and a flush during a copy
    task test_epoch_spacing();
      bit [63:0] last_start, base;
      bit refused;
      int count;
      bit [31:0] data;
      start_traffic(4);
      start_channels(0, NUM_CHANNELS - 1, 100, last_start);
      wait_sample(last_start);

      // Refuse schedules armed on a sample already past
      arm_periodic(apply_index(now()) - 5, 1000);
      arm_oneshot(apply_index(now()) - 1, refused);
      expect_equal("one-shot in the past PSLVERR", refused, 1);

      // Place a one-shot epoch 10 samples after a periodic one
      base = apply_index(now()) + 400;
      arm_periodic(base, 1000);
      arm_oneshot(base + 10, refused);
      wait_record(base + 10);
      drain_records(count);
      expect_equal("records after a close pair", count, 1);
      read_expect("EPOCH_DROPPED", timing.dropped, "after a close pair");
      read_expect("EPOCH_SEQUENCE", timing.sequence_count, "after a close pair");

      // Place two epochs on one sample and one exactly 32 samples later
      base = timing.next_periodic;
      arm_oneshot(base, refused);
      write_expect("EPOCH_ONESHOT_LO", 32'(base + 5), 1, "(while armed)");
      write_expect("EPOCH_ONESHOT_HI", 0, 1, "(while armed)");
      wait_sample(base + 2);
      arm_oneshot(base + 32, refused);
      wait_record(base + 32);
      drain_records(count);
      expect_equal("records at the minimum spacing", count, 2);

      // Fill the FIFO with two records and drop the third for lack of room
      stop_epochs();
      base = apply_index(now()) + 100;
      arm_periodic(base, 60);
      wait_record(base + 60 * 3);
      stop_epochs();
      read_expect("MEAS_LEVEL", 172, "with two records");
      read_expect("EPOCH_DROPPED", timing.dropped, "after a full FIFO");
      drain_records(count);
      expect_equal("records from a full FIFO", count, 2);

      // Flush while a record is copied, losing it and keeping the next one whole
      base = apply_index(now()) + 50;
      arm_oneshot(base, refused);
      do read_reg("MEAS_STATUS", data);
      while (regs.get_field("MEAS_STATUS_COPYING", data) == 0 && next_index < base + 20);
      expect_equal("COPYING seen after the epoch", regs.get_field("MEAS_STATUS_COPYING", data), 1);
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
      read_reg("MEAS_STATUS", data);
      expect_equal("FLUSH_PENDING during the copy", regs.get_field("MEAS_STATUS_FLUSH_PENDING", data), 1);
      wait_cycles(200);
      read_expect("MEAS_LEVEL", 0, "after a flush during a copy");
      void'(taken.pop_back());
      timing.fifo_words = 0;
      base = apply_index(now()) + 50;
      arm_oneshot(base, refused);
      wait_record(base);
      drain_records(count);
      expect_equal("records after the flush", count, 1);

      // Pop a word while a flush waits for the copy of a second record
      base = apply_index(now()) + 30;
      arm_oneshot(base, refused);
      wait_record(base);
      base = apply_index(now()) + 30;
      arm_oneshot(base, refused);
      do read_reg("MEAS_STATUS", data);
      while (regs.get_field("MEAS_STATUS_COPYING", data) == 0 && next_index < base + 20);
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
      read_reg("MEAS_DATA", data);
      expect_equal("pop while a flush waits", {data[31:24], data[15:0]},
                   {8'h80 | 8'd86, 16'(headers[taken[0]].sequence_count)});
      wait_cycles(200);
      read_expect("MEAS_LEVEL", 0, "after the waiting flush");
      taken.delete();
      timing.fifo_words = 0;

      // Flush a few cycles after an epoch strobe, before the copy may have started
      for (int delay = 0; delay < 4; delay++) begin
        bit [31:0] level;
        longint flush_cycle;
        base = apply_index(now()) + 30;
        arm_oneshot(base, refused);
        while (!corr.records.exists(base)) wait_cycles(1);
        wait_cycles(delay);
        write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
        flush_cycle = last_access();
        wait_cycles(200);
        read_reg("MEAS_LEVEL", level);
        $display("   flush %0d cycles after the epoch's baseband strobe leaves %0d words",
                 flush_cycle - (stamp_of[base] + 2), level);
        checks++;
        if (level != 0 && level != 86) fail($sformatf("flush near an epoch left %0d words", level));
        if (level == 0) taken.delete();
        drain_records(count);
        timing.fifo_words = 0;
      end
    endtask

    // Idle and restart one channel while the others run, with its dump in the loop engine
    task test_restart();
      bit [63:0] last_start, applied;
      bit refused;
      int count, ch, pops;
      command_t command;
      start_traffic(6);
      start_channels(0, NUM_CHANNELS - 1, 150, last_start);
      wait_sample(last_start);
      arm_periodic(apply_index(now()) + 200, 237);
      close_loops();
      for (int round = 0; round < 12; round++) begin
        // Wait for the loop engine to take a dump, then idle that channel at once
        pops = dumps_checked;
        while (dumps_checked == pops) begin
          wait_cycles(1);
          if (rng.below(64) == 0) drain_records(count);
        end
        ch = last_pop_channel;
        idle_channel(ch);
        $display("   channel %0d idled %0d cycles after its dump was taken", ch, now() - last_pop_cycle);
        drain_records(count);
        wait_cycles(rng.range(50, 800));
        command = random_start(apply_index(now()) + 64'(rng.range(10, 300)), rng.range(1, 32));
        if (rng.below(2) == 0 && ch < rf.satellites.size())
          command = matched_start(apply_index(now()) + 10, rf.satellites[ch]);
        issue(ch, command, refused, applied);
        if (refused) fail($sformatf("restart of channel %0d refused", ch));
        hand_rates(ch, command);
        drain_records(count);
      end
      wait_cycles(2000);
      stop_epochs();
      wait_cycles(400);
      drain_records(count);
      checks++;
      if (records_checked < 10) fail($sformatf("only %0d records", records_checked));
    endtask

    // PPS helpers
    task pps_commit(bit is_offset, longint value);
      bit error, expected;
      longint w;
      string base;
      base = is_offset ? "PPS_OFFSET" : "PPS_PERIOD";
      write_reg({base, "_LO"}, value[31:0]);
      regs.write({base, "_HI"}, 32'(value[47:32]), error);
      w = last_access();
      expected = judge_commit(is_offset, value, w);
      checks++;
      if (error != expected)
        fail($sformatf("%s commit %0d in cycle %0d: PSLVERR %b, model %b", base, value, w, error, expected));
    endtask

    // Commit so that the high-word write completes in cycle w
    task pps_commit_at(bit is_offset, longint value, longint w);
      bit error, expected;
      string base;
      base = is_offset ? "PPS_OFFSET" : "PPS_PERIOD";
      write_reg({base, "_LO"}, value[31:0]);
      while (now() < w - 2 - COMMIT_WAIT_STATES) wait_cycles(1);
      regs.write({base, "_HI"}, 32'(value[47:32]), error);
      expect_equal("commit cycle", last_access(), w);
      expected = judge_commit(is_offset, value, last_access());
      checks++;
      if (error != expected)
        fail($sformatf("%s commit in cycle %0d: PSLVERR %b, model %b", base, last_access(), error, expected));
    endtask

    // Wait until no edge is near, so that a commit does not meet a target recomputation
    task pps_wait_quiet();
      while (timing.edges.size() > 0 && now() - timing.edges[$].edge_cycle < 24) wait_cycles(1);
    endtask

    // Read back the last edge and its residual
    task pps_check_last_edge();
      bit [63:0] edge_cycle;
      bit [31:0] residual;
      bit error;
      if (timing.edges.size() == 0) return;
      regs.read64("PPS_EDGE", edge_cycle, error);
      read_reg("PPS_RESIDUAL", residual);
      if (timing.edges.size() > 0 && now() - timing.edges[$].edge_cycle < 8) return;
      expect_equal("PPS_EDGE", edge_cycle, timing.edges[$].edge_cycle);
      expect_equal("PPS_RESIDUAL", residual, timing.edges[$].residual);
    endtask

    // Read the scheduled target, fraction after the low word
    task pps_check_next();
      bit [31:0] low, fraction, high, status;
      read_reg("PPS_NEXT_LO", low);
      read_reg("PPS_NEXT_FRAC", fraction);
      read_reg("PPS_NEXT_HI", high);
      read_reg("PPS_STATUS", status);
      expect_equal("PPS_NEXT_HI", high, timing.target[79:48]);
      expect_equal("PPS_NEXT_LO", low, timing.target[47:16]);
      expect_equal("PPS_NEXT_FRAC", fraction, timing.target[15:0]);
      expect_equal("PPS_STATUS SCHEDULED", regs.get_field("PPS_STATUS_SCHEDULED", status), timing.pps_enable);
    endtask

    // Use case 4: edge cycle and residual over period and offset changes
    task test_pps();
      longint period, start, limit, to_edge;
      bit [31:0] data;
      bit error;
      int edges_before;
      reset_dut(4);
      stream_on = 1;

      // Set a short pulse and guard, and a period of about 3,000.37 cycles
      write_reg("PPS_WIDTH", 40);
      timing.pps_width = 40;
      write_reg("PPS_GUARD", 64);
      timing.pps_guard = 64;
      limit = (40 + 64) * 65536;

      // Refuse an enable and a period commit that leave less than width plus guard
      pps_commit(0, limit - 1);
      pps_commit(0, limit);
      start = now() + 400;
      write_reg("PPS_START_LO", start[31:0]);
      write_reg("PPS_START_HI", start[63:32]);
      write_reg("PPS_WIDTH", 41);
      timing.pps_width = 41;
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable with a period below width plus guard PSLVERR", error, 1);
      write_reg("PPS_WIDTH", 40);
      timing.pps_width = 40;
      period = 3000 * 65536 + 24250;
      pps_commit(0, period);
      start = now() + 30;
      write_reg("PPS_START_LO", start[31:0]);
      write_reg("PPS_START_HI", start[63:32]);
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable with a start inside the guard PSLVERR", error, 1);
      start = now() + 400;
      write_reg("PPS_START_LO", start[31:0]);
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable PSLVERR", error, timing.write_pps_enable(1, start, last_access()));
      write_expect("PPS_WIDTH", 50, 1, "(while enabled)");
      write_expect("PPS_GUARD", 80, 1, "(while enabled)");

      // Let edges run and check each one
      for (int round = 0; round < 60; round++) begin
        int action;
        edges_before = timing.edges.size();
        while (timing.edges.size() == edges_before) wait_cycles(1);
        wait_cycles(10 + rng.below(40));
        pps_check_last_edge();
        pps_check_next();
        pps_wait_quiet();
        to_edge = timing.ceil_cycle(timing.target) - now();
        action = rng.below(9);
        case (action)
          // Period change early in the period
          0: pps_commit(0, 2900 * 65536 + longint'(rng.below(65536 * 200)));
          // Offset within range, either sign
          1: pps_commit(1, longint'(rng.below(65536 * 400)) - 65536 * 200);
          // Offset that would crowd the previous edge, refused
          2: pps_commit(1, -(timing.interval - limit) - 65536 * longint'(rng.range(1, 50)));
          // Commit inside the guard before the next edge
          3: begin
            while (timing.ceil_cycle(timing.target) - now() > 64 - 6) wait_cycles(1);
            pps_commit(1, 65536 * longint'(rng.range(1, 30)) + 1234);
          end
          // Commit late in a period whose new target would already be in the past
          4: begin
            while (timing.ceil_cycle(timing.target) - now() > 64 + 40) wait_cycles(1);
            pps_commit(0, timing.pps_period - 65536 * 200);
          end
          // Commit in the cycle before an edge, in the edge cycle and in the cycle after it
          6, 7, 8: begin
            longint edge_cycle;
            edge_cycle = timing.ceil_cycle(timing.target);
            while (timing.ceil_cycle(timing.target) - now() > 64 + 40) wait_cycles(1);
            if (action == 6) pps_commit_at(1, 65536 * 7 + 99, edge_cycle - 1);
            else pps_commit_at(0, 3000 * 65536 + longint'(rng.below(65536 * 20)), edge_cycle + action - 7);
          end
          // Low word before the guard and high word after it
          default: begin
            longint value;
            value = 3000 * 65536 + longint'(rng.below(65536));
            while (timing.ceil_cycle(timing.target) - now() > 64 + 4) wait_cycles(1);
            pps_commit(0, value);
          end
        endcase
        if (round % 10 == 9) $display("   %0d PPS edges checked", timing.edges.size());
      end
      stream_on = 0;
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      wait_cycles(60);
      expect_equal("PPS edges seen", pps_edges_seen, timing.edges.size());
      pps_edges_seen = 0;
    endtask

    // Event helpers
    task event_pulse(int high_cycles, int low_cycles);
      event_level = 1;
      wait_cycles(high_cycles);
      event_level = 0;
      wait_cycles(low_cycles);
    endtask

    task check_event_pops(int count);
      bit [31:0] data;
      bit [63:0] stamp;
      bit error;
      for (int k = 0; k < count; k++) begin
        read_reg("EVENT_POP", data);
        if (timing.event_fifo.size() == 0) begin
          expect_equal("EVENT_POP VALID on empty", regs.get_field("EVENT_POP_VALID", data), 0);
          continue;
        end
        expect_equal("EVENT_POP VALID", regs.get_field("EVENT_POP_VALID", data), 1);
        expect_equal("EVENT_POP MERGED", regs.get_field("EVENT_POP_MERGED", data), timing.event_fifo[0].merged);
        regs.read64("EVENT_STAMP", stamp, error);
        expect_equal("EVENT_STAMP", stamp, timing.event_fifo[0].stamp);
        void'(timing.event_fifo.pop_front());
      end
    endtask

    // Event stamps, merging, overflow and flush
    task test_events();
      bit [31:0] data, mask;
      reset_dut(4);
      stream_on = 1;
      wait_cycles(20);

      // Single events far apart
      for (int k = 0; k < 5; k++) event_pulse(rng.range(2, 10), rng.range(70, 200));
      wait_cycles(80);
      read_expect("EVENT_LEVEL", timing.event_fifo.size());
      check_event_pops(6);

      // Bursts closer than the merge spacing
      for (int k = 0; k < 6; k++) begin
        repeat (rng.range(2, 6)) event_pulse(2, rng.range(2, 12));
        wait_cycles(rng.range(64, 150));
      end
      wait_cycles(80);
      check_event_pops(timing.event_fifo.size());
      read_expect("EVENT_MERGED", timing.events_merged);

      // Overflow the FIFO and then flush it
      for (int k = 0; k < 11; k++) event_pulse(3, 80);
      wait_cycles(80);
      read_expect("EVENT_LEVEL", timing.event_fifo.size());
      read_expect("EVENT_DROPPED", timing.events_dropped);

      // Check the overflow bit and the level source of a full FIFO
      write_reg("EVENT_CONTROL", regs.put_field("EVENT_CONTROL_THRESHOLD", 3));
      mask = 32'(regs.value("INT_EVENT_LEVEL_MASK")) | 32'(regs.value("INT_EVENT_OVERFLOW_MASK"));
      read_reg("INT_STATUS", data);
      expect_equal("EVENT_LEVEL and EVENT_OVERFLOW with 8 entries", data & mask, mask);
      write_reg("INT_STATUS", mask);
      read_reg("INT_STATUS", data);
      expect_equal("EVENT_LEVEL after W1C with 8 entries", data & mask, regs.value("INT_EVENT_LEVEL_MASK"));
      check_event_pops(3);
      write_reg("EVENT_CONTROL", regs.put_field("EVENT_CONTROL_FLUSH", 1));
      timing.event_fifo.delete();
      read_expect("EVENT_LEVEL", 0, "after flush");
      write_reg("INT_STATUS", mask);
      read_reg("INT_STATUS", data);
      expect_equal("EVENT_LEVEL after W1C with an empty FIFO", data & mask, 0);
      check_event_pops(1);
      event_pulse(2, 100);
      check_event_pops(2);
    endtask

    // Raise i_event in each cycle from four before the end of a reset to two after it. A level first
    // sampled high at or before the releasing edge (cycle -1) is no event, a later one is stamped
    // with its cycle. The synchronizer's first flop keeps sampling through the reset.
    task test_event_reset();
      int entries;
      reset_dut(4);
      stream_on = 1;
      for (int first_high = -4; first_high <= 2; first_high++) begin
        $display("top.event_reset: i_event first high in cycle %0d", first_high);
        event_level = 0;
        wait_cycles(10);

        // Hold the reset for eight cycles and raise the pin inside it
        @(negedge pins.clk);
        pins.rst_n = 0;
        in_reset = 1;
        for (int c = -8; c <= -1; c++) begin
          @(negedge pins.clk);
          if (c == first_high) pins.event_in = 1;
        end
        pins.rst_n = 1;
        origin = bench_cycle + 1;
        reset_models();
        in_reset = 0;

        // Keep a level raised in reset out of the model, and raise the later ones through it
        event_level = first_high < 0;
        last_event_level = event_level;
        if (first_high >= 0) begin
          wait_cycles(first_high + 1);
          event_level = 1;
        end
        wait_cycles(20);
        event_level = 0;
        wait_cycles(80);

        entries = timing.event_fifo.size();
        expect_equal($sformatf("entries for a first high sample in cycle %0d", first_high), entries,
                     first_high >= 0 ? 1 : 0);
        read_expect("EVENT_LEVEL", entries);
        check_event_pops(entries + 1);
        read_expect("EVENT_MERGED", 0);
      end
    endtask

    // Wait for o_irq with a timeout; returns the cycle or -1
    task wait_irq(bit level, int limit, output longint seen);
      seen = -1;
      for (int k = 0; k < limit; k++) begin
        if (pins.irq === level) begin
          seen = now();
          return;
        end
        wait_cycles(1);
      end
    endtask

    // Interrupt status, enable, pending and o_irq
    task test_interrupts();
      bit [31:0] data, mask;
      longint seen, strobe_cycle, pps_start;
      bit [63:0] base;
      int count;
      bit refused;
      bit [63:0] applied;
      command_t command;
      reset_dut(4);
      stream_on = 1;
      wait_cycles(30);

      // A dropped strobe sets SAMPLE_OVERRUN but leaves o_irq low while disabled
      mask = 32'(regs.value("INT_SAMPLE_OVERRUN_MASK"));
      strobe_gap = 3;
      wait_cycles(4);
      strobe_gap = FRAME_CYCLES;
      wait_cycles(10);
      read_reg("INT_STATUS", data);
      expect_equal("SAMPLE_OVERRUN set", data & mask, mask);
      expect_equal("o_irq with nothing enabled", pins.irq, 0);
      read_expect("INT_PENDING", 0, "with nothing enabled");
      read_reg("FE_OVERRUN_COUNT", data);
      expect_equal("FE_OVERRUN_COUNT", data, overruns);

      // Enabling raises o_irq, and W1C clears it
      write_reg("INT_ENABLE", mask);
      wait_cycles(1);
      expect_equal("o_irq once enabled", pins.irq, 1);
      read_expect("INT_PENDING", mask);
      write_reg("INT_STATUS", mask);
      wait_cycles(1);
      expect_equal("o_irq after W1C", pins.irq, 0);
      read_expect("INT_STATUS", 0, "after W1C");

      // A new overrun raises o_irq in the cycle after the dropped strobe
      count = overruns;
      strobe_gap = 3;
      while (overruns == count) wait_cycles(1);
      strobe_gap = FRAME_CYCLES;
      strobe_cycle = last_overrun;
      wait_irq(1, 10, seen);
      expect_equal("o_irq cycle after an overrun", seen, strobe_cycle + 1);
      write_reg("INT_STATUS", mask);
      write_reg("INT_ENABLE", 0);

      // A late start sets LATE_START and its channel bit
      mask = 32'(regs.value("INT_LATE_START_MASK"));
      write_reg("INT_ENABLE", mask);
      wait_cycles(400);
      command = random_start(apply_index(now()) - 30, 4);
      issue(7, command, refused, applied);
      wait_irq(1, 50, seen);
      expect_equal("o_irq on a late start", seen >= 0, 1);
      read_expect("CH_LATE_START", 32'h80);
      read_reg("INT_STATUS", data);
      expect_equal("LATE_START set", data & mask, mask);
      write_reg("CH_LATE_START", 32'h80);
      write_reg("INT_STATUS", mask);
      wait_cycles(1);
      expect_equal("o_irq after clearing the late start", pins.irq, 0);

      // An event sets EVENT, and EPOCH_READY follows a record
      mask = 32'(regs.value("INT_EVENT_MASK")) | 32'(regs.value("INT_EPOCH_READY_MASK"));
      write_reg("INT_ENABLE", mask);
      event_pulse(3, 90);
      read_reg("INT_STATUS", data);
      expect_equal("EVENT set", data & 32'(regs.value("INT_EVENT_MASK")), 32'(regs.value("INT_EVENT_MASK")));
      arm_oneshot(apply_index(now()) + 40, refused);
      wait_cycles(400);
      read_reg("INT_STATUS", data);
      expect_equal("EPOCH_READY set", data & mask, mask);
      expect_equal("o_irq with two sources", pins.irq, 1);
      write_reg("INT_STATUS", 32'(regs.value("INT_EVENT_MASK")));
      wait_cycles(1);
      expect_equal("o_irq with one source left", pins.irq, 1);
      write_reg("INT_STATUS", 32'(regs.value("INT_ALL_MASK")));
      wait_cycles(1);
      expect_equal("o_irq after clearing all", pins.irq, 0);
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
      void'(taken.pop_front());
      timing.fifo_words = 0;

      // The measurement level source holds its bit while the condition lasts
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_THRESHOLD", 86));
      mask = 32'(regs.value("INT_MEAS_LEVEL_MASK"));
      write_reg("INT_ENABLE", mask);
      arm_oneshot(apply_index(now()) + 40, refused);
      wait_cycles(400);
      expect_equal("o_irq on the measurement level", pins.irq, 1);
      write_reg("INT_STATUS", mask);
      read_reg("INT_STATUS", data);
      expect_equal("MEAS_LEVEL stays set while the level holds", data & mask, mask);
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
      void'(taken.pop_front());
      timing.fifo_words = 0;
      write_reg("INT_STATUS", mask);
      read_reg("INT_STATUS", data);
      expect_equal("MEAS_LEVEL clear after the flush", data & mask, 0);

      // A PPS edge makes PPS read 1 and raises o_irq in the edge cycle
      mask = 32'(regs.value("INT_PPS_MASK"));
      write_reg("INT_ENABLE", mask);
      write_reg("PPS_WIDTH", 20);
      timing.pps_width = 20;
      write_reg("PPS_GUARD", 32);
      timing.pps_guard = 32;
      pps_commit(0, 600 * 65536 + 300);
      pps_start = now() + 150;
      write_reg("PPS_START_LO", 32'(pps_start));
      write_reg("PPS_START_HI", 0);
      write_reg("PPS_CONTROL", 1);
      void'(timing.write_pps_enable(1, pps_start, last_access()));
      wait_irq(1, 400, seen);
      wait_cycles(1);
      expect_equal("o_irq cycle of a PPS edge", seen, timing.edges.size() > 0 ? timing.edges[0].edge_cycle : -1);
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      write_reg("INT_STATUS", mask);

      // A dropped epoch sets EPOCH_DROPPED
      mask = 32'(regs.value("INT_EPOCH_DROPPED_MASK"));
      write_reg("INT_ENABLE", mask);
      base = apply_index(now()) + 40;
      arm_periodic(base, 1000);
      arm_oneshot(base + 5, refused);
      wait_record(base + 5);
      read_reg("INT_STATUS", data);
      expect_equal("EPOCH_DROPPED set", data & mask, mask);
      expect_equal("o_irq on a dropped epoch", pins.irq, 1);
      stop_epochs();
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
      taken.delete();
      timing.fifo_words = 0;
      write_reg("INT_STATUS", 32'(regs.value("INT_ALL_MASK")));
      write_reg("INT_ENABLE", 0);
      wait_cycles(1);
      expect_equal("o_irq at the end", pins.irq, 0);
    endtask

    // Reset during an APB access, a record copy and a PPS pulse, then serve the first cycle
    task test_reset();
      bit [63:0] last_start;
      bit [31:0] data;
      bit error;
      bit [31:0] words[86];
      bit refused;
      longint pps_start;
      for (int scene = 0; scene < 3; scene++) begin
        start_traffic(4);
        start_channels(0, 7, 100, last_start);
        write_reg("PPS_WIDTH", 300);
        timing.pps_width = 300;
        write_reg("PPS_GUARD", 64);
        timing.pps_guard = 64;
        pps_commit(0, 1000 * 65536);
        pps_start = now() + 200;
        write_reg("PPS_START_LO", 32'(pps_start));
        write_reg("PPS_START_HI", 0);
        write_reg("PPS_CONTROL", 1);
        void'(timing.write_pps_enable(1, pps_start, last_access()));
        check_pps = 0;
        arm_periodic(last_start + 100, 200);
        wait_sample(last_start + 100 + 200 * 2);
        case (scene)
          // Reset in the access phase of a read
          0: begin
            @(negedge pins.clk);
            apb.vif.psel = 1;
            apb.vif.pwrite = 0;
            apb.vif.paddr = regs.address("SCRATCH");
            @(negedge pins.clk);
            apb.vif.penable = 1;
            pins.rst_n = 0;
            in_reset = 1;
          end
          // Reset while a record is copied, with room in the FIFO so that the epoch is taken
          1: begin
            int count;
            bit [63:0] epoch;
            drain_records(count);
            epoch = timing.next_periodic;
            while (next_index <= epoch) wait_cycles(1);
            wait_cycles(40);
            checks++;
            if (!headers.exists(epoch)) fail($sformatf("epoch at sample %0d before the reset was not taken", epoch));
            @(negedge pins.clk);
            pins.rst_n = 0;
            in_reset = 1;
          end
          // Reset in the middle of a PPS pulse
          default: begin
            while (pins.pps !== 1'b1) wait_cycles(1);
            wait_cycles(100);
            @(negedge pins.clk);
            pins.rst_n = 0;
            in_reset = 1;
          end
        endcase

        // Outputs stay low through reset, even with an access pending
        for (int k = 0; k < 6; k++) begin
          @(negedge pins.clk);
          #1;
          if (k > 0) begin
            expect_equal($sformatf("o_pready in reset (scene %0d)", scene), apb.vif.pready, 0);
            expect_equal("o_pps in reset", pins.pps, 0);
            expect_equal("o_irq in reset", pins.irq, 0);
          end
        end
        apb.idle();

        // Release and drive a setup phase and a strobe in the first cycle
        pins.rst_n = 1;
        origin = bench_cycle + 1;
        reset_models();
        in_reset = 0;
        check_pps = 1;
        stream_on = 1;
        last_strobe = -100;
        @(negedge pins.clk);
        apb.free_time = $realtime;
        regs.read("SCRATCH", data, error);
        expect_equal($sformatf("first read after reset (scene %0d)", scene), {error, data}, 0);
        expect_equal("first read completes after its wait state in cycle 2", last_access(), 2);
        expect_equal("first strobe cycle", stamp_of[0], 0);
        write_expect("SCRATCH", 32'h600D_0000 + scene, 0);
        read_expect("SCRATCH", 32'h600D_0000 + scene);
        read_expect("MEAS_LEVEL", 0, "after reset");
        read_expect("EPOCH_SEQUENCE", 0, "after reset");
        read_expect("PPS_STATUS", 0, "after reset");
        read_expect("INT_STATUS", 0, "after reset");

        // The sample of cycle 0 is index 0, so a one-shot epoch at 40 carries stamp 200
        arm_oneshot(64'd40, refused);
        wait_record(64'd40);
        read_record(words);
        void'(check_record(words, taken.pop_front()));
        read_expect("MEAS_LEVEL", 0, "after the first record");
      end
      stream_on = 0;
    endtask

    // Start four channels a few samples ahead, so that a reset finds them running
    task start_reset_traffic();
      bit refused;
      bit [63:0] applied;
      for (int ch = 0; ch < 4; ch++) begin
        issue(ch, random_start(apply_index(now()) + 64'd10, ch + 1), refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", ch));
      end
    endtask

    // Resets of 1 to 6 cycles placed 1 to 3 cycles after an accepted strobe, each followed by a
    // strobe in cycle 0
    task test_reset_strobe();
      apb_transfer_t item;
      bit [31:0] words[86];
      bit [31:0] data;
      bit refused;
      longint strobe_cycle, u;
      start_traffic(0);
      start_reset_traffic();
      wait_cycles(200);
      for (int lag = 1; lag <= 3; lag++) begin
        for (int length = 1; length <= 6; length++) begin
          // Pull reset low lag cycles after an accepted strobe
          do wait_cycles(1); while (!(any_accepted && now() == last_accept + lag));
          strobe_cycle = last_accept;
          pins.rst_n = 0;
          in_reset = 1;
          $display("[%0d] reset low for %0d cycles from %0d cycles after the strobe accepted in cycle %0d", now(),
                   length, lag, strobe_cycle);
          repeat (length) @(negedge pins.clk);

          // Release, so that the bench drives a strobe in cycle 0
          pins.rst_n = 1;
          origin = bench_cycle + 1;
          reset_models();
          foreach (corr.dump_lengths[p]) corr.dump_lengths[p] = 1;
          in_reset = 0;

          // Read the sample counter once the baseband strobe of sample 0 has passed
          while (now() < 2) wait_cycles(1);
          item = '{write: 0, address: regs.address("TIME_SAMPLE_LO"), strobe: 4'h0, default: 0};
          apb.transfer(item);
          u = item.setup_cycle + 1 - origin;
          $display("[%0d] TIME_SAMPLE_LO read in cycle %0d: %0d", now(), u, item.data);
          expect_equal($sformatf("TIME_SAMPLE_LO in cycle %0d (lag %0d, reset %0d cycles)", u, lag, length), item.data,
                       apply_index(u - 1));
          checks++;
          if (apply_index(u - 1) != 1)
            fail($sformatf("TIME_SAMPLE_LO read in cycle %0d does not count sample 0 alone", u));
          regs.read("TIME_CYCLE_LO", data, refused);
          expect_equal("TIME_CYCLE_LO in its first access cycle", data, last_access() - 1);
          read_expect("FE_OVERRUN_COUNT", 0, "after reset");

          // Take a record on sample 60 with four channels running, whose stamp must be cycle 300
          start_reset_traffic();
          arm_oneshot(64'd60, refused);
          if (refused) fail("one-shot epoch on sample 60 refused");
          wait_record(64'd60);
          read_record(words);
          expect_equal("stamp of sample 60", longint'({words[5], words[4]}), 300);
          void'(check_record(words, taken.pop_front()));
        end
      end
    endtask

    // A channel idle and FIFO flushes alone in mid-traffic
    task test_firmware_restart();
      bit [63:0] last_start;
      int count;
      bit [31:0] data;
      start_traffic(6);
      start_channels(0, NUM_CHANNELS - 1, 100, last_start);
      wait_sample(last_start);
      arm_periodic(apply_index(now()) + 200, 300);
      for (int round = 0; round < 8; round++) begin
        wait_cycles(rng.range(300, 1500));
        drain_records(count);
        case (round % 3)
          0: idle_channel(rng.below(NUM_CHANNELS));
          1: begin
            // Flush between records
            read_reg("MEAS_STATUS", data);
            if (regs.get_field("MEAS_STATUS_COPYING", data) == 0) begin
              read_reg("MEAS_LEVEL", data);
              write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_FLUSH", 1));
              repeat (data / 86) void'(taken.pop_front());
              timing.fifo_words = 0;
              read_expect("MEAS_LEVEL", 0, "after a flush between records");
            end
          end
          // Flush an event FIFO that holds an entry, and the data-bit FIFO
          default: begin
            event_pulse(2, 100);
            read_expect("EVENT_LEVEL", timing.event_fifo.size(), "before an event flush");
            checks++;
            if (timing.event_fifo.size() == 0) fail("no event entry to flush");
            write_reg("EVENT_CONTROL", regs.put_field("EVENT_CONTROL_FLUSH", 1));
            timing.event_fifo.delete();
            read_expect("EVENT_LEVEL", 0, "after an event flush");
            write_reg("LOOP_BIT_FIFO_FLUSH", 1);
          end
        endcase
      end
      stop_epochs();
      wait_cycles(600);
      drain_records(count);
      checks++;
      if (records_checked < 4) fail($sformatf("only %0d records", records_checked));
    endtask

    // Use case 5: change one channel and the PPS offset while the others run
    task test_reconfigure();
      bit [63:0] last_start, applied;
      bit refused;
      int count;
      longint pps_start;
      command_t command;
      start_traffic(6);
      start_channels(0, NUM_CHANNELS - 1, 100, last_start);
      write_reg("PPS_WIDTH", 40);
      timing.pps_width = 40;
      write_reg("PPS_GUARD", 64);
      timing.pps_guard = 64;
      pps_commit(0, 2500 * 65536 + 777);
      pps_start = now() + 300;
      write_reg("PPS_START_LO", 32'(pps_start));
      write_reg("PPS_START_HI", 0);
      regs.write("PPS_CONTROL", 1, refused);
      expect_equal("PPS enable PSLVERR", refused, timing.write_pps_enable(1, pps_start, last_access()));
      arm_periodic(last_start + 200, 211);
      close_loops();

      // Let the loops run for 2 ms so that some channels reach bit sync first
      wait_sample(last_start + 2 * SAMPLES_PER_MS);
      for (int round = 0; round < 24; round++) begin
        command = '{op: CMD_RATES, mode: MODE_TRACK, spacing: SPACING_HALF, default: 0};
        case (round % 4)
          0: begin
            command = random_start(0, 1);
            command.op = CMD_RATES;
          end
          1: begin
            command.op = CMD_PROFILE;
            command.profile = 2'(rng.below(4));
          end
          2: begin
            command.op = CMD_SPACING;
            command.spacing = spacing_e'(rng.below(3));
          end
          default: ;
        endcase
        if (round % 6 == 5) check_channel_status();
        if (round % 4 != 3) begin
          issue(5, command, refused, applied);
          if (refused) fail("reconfiguration of channel 5 refused");
        end else begin
          pps_wait_quiet();
          pps_commit(1, longint'(rng.below(65536 * 100)) - 65536 * 50);
        end
        wait_cycles(rng.range(1000, 8000));
        drain_records(count);
      end
      stop_epochs();
      wait_cycles(400);
      drain_records(count);
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      expect_equal("visit errors", visit_errors, 0);
    endtask

    // Sample formats, IF changes and overruns through the channel sums
    task test_front_end();
      bit [63:0] last_start;
      bit [31:0] data;
      int count;
      start_traffic(6, FORMAT_COMPLEX, 1);
      start_channels(0, NUM_CHANNELS - 1, 80, last_start);
      wait_sample(last_start + 16368 * 2);
      set_front_end(FORMAT_COMPLEX, 32'h0001_2345);
      wait_sample(next_index + 16368);
      rf.format = FORMAT_REAL;
      rf.if_hz = 4.092e6;
      set_front_end(FORMAT_REAL, IF_STEP_4092 + 32'h0000_1000);
      wait_sample(next_index + 16368);

      // Drop a few strobes and check the count
      for (int k = 0; k < 3; k++) begin
        strobe_gap = 3;
        wait_cycles(4);
        strobe_gap = FRAME_CYCLES;
        wait_cycles(2000);
      end
      read_reg("FE_OVERRUN_COUNT", data);
      expect_equal("FE_OVERRUN_COUNT", data, overruns);
      wait_sample(next_index + 16368);
      checks++;
      if (dumps_checked < 16 * 3) fail($sformatf("only %0d dumps compared", dumps_checked));
      expect_equal("dump errors", dump_errors, 0);
    endtask

    // Data bits from satellites started in track on their truth

    // Place a satellite on a code epoch at the start sample, with a sign change at the bit edge 1 ms later
    function void place_bit_satellite(int prn, real doppler, longint start);
      real rate;
      mrl_satellite satellite;
      rate = (CHIP_RATE_HZ + doppler / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
      rf.add_satellite(prn, 45.0 + 3.0 * rng.uniform(), doppler,
                       real'(CODE_LENGTH * (MS_PER_BIT - 1)) - (real'(start) - 0.5) * rate);
      satellite = rf.satellites[rf.satellites.size()-1];
      satellite.data_bits[1] = -satellite.data_bits[0];
    endfunction

    // Give the carrier phase that wipes a satellite to a positive prompt I at sample n.
    // The front end mixes with its table entry at (k + 0.5) x 45 degrees, which lies 1/16 cycle past
    // the exact IF phase of every sample, so the truth is shifted by 1/16 cycle.
    function bit [31:0] truth_carrier_phase(mrl_satellite satellite, longint n);
      real cycles;
      cycles = satellite.carrier_phase_cycles + satellite.doppler_hz * real'(n) / SAMPLE_RATE_HZ - 0.0625;
      cycles = cycles - $floor(cycles);
      return 32'(longint'(cycles * 4294967296.0));
    endfunction

    // Measure the carrier phase error of a channel model against its satellite, in cycles
    function real carrier_residual(mrl_satellite satellite, bit [63:0] phase, longint n);
      real truth, channel;
      truth = satellite.carrier_phase_cycles + satellite.doppler_hz * real'(n) / SAMPLE_RATE_HZ - 0.0625;
      channel = real'(phase[31:0]) / 4294967296.0;
      truth = truth - channel;
      return truth - $floor(truth + 0.5);
    endfunction

    // Find the last sample whose code position lies before the given chip count
    function longint last_before(mrl_satellite satellite, real chips);
      real rate;
      rate = (CHIP_RATE_HZ + satellite.doppler_hz / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
      return longint'($ceil((chips - satellite.code_phase_chips) / rate)) - 1;
    endfunction

    task program_dump_lengths(int lengths[NUM_PROFILES]);
      for (int p = 0; p < NUM_PROFILES; p++) begin
        bit error;
        apb.write(regs.indexed("LOOP_PROFILE_ORDER", p),
                  regs.put_field("LOOP_PROFILE_ORDER_PLL_ORDER", 2) |
                  regs.put_field("LOOP_PROFILE_ORDER_FLL_ORDER", 1) |
                  regs.put_field("LOOP_PROFILE_ORDER_DLL_ORDER", 1) |
                  regs.put_field("LOOP_PROFILE_ORDER_DUMP_MS", lengths[p]), error);
        if (error) fail("profile write refused");
        corr.dump_lengths[p] = lengths[p];
      end
      close_loops();
    endtask

    task read_indexed(string name, int index, output bit [31:0] data);
      bit error;
      apb.read(regs.indexed(name, index), data, error);
      if (error) fail($sformatf("read %s_%0d refused", name, index));
    endtask

    task pop_bits(ref int channels[$], ref int signs[$], ref longint ends[$]);
      bit [31:0] word, low, high;
      forever begin
        read_reg("LOOP_BIT_FIFO_POP", word);
        if (!regs.get_field("LOOP_BIT_FIFO_POP_VALID", word)) break;
        read_reg("LOOP_BIT_FIFO_INDEX_LO", low);
        read_reg("LOOP_BIT_FIFO_INDEX_HI", high);
        channels.push_back(int'(regs.get_field("LOOP_BIT_FIFO_POP_CHANNEL", word)));
        signs.push_back(int'(regs.get_field("LOOP_BIT_FIFO_POP_SIGN", word)));
        ends.push_back(longint'({high, low}));
        $display("[%0d] data bit of channel %0d, sign %0d, end sample %0d", now(), channels[$], signs[$],
                 ends[$]);
      end
    endtask

    // Track eight channels, two on each profile, from their truth to one whole data bit
    task test_data_bits(int lengths[NUM_PROFILES]);
      localparam int CHANNELS = 8;
      longint starts[CHANNELS];
      longint last_end[CHANNELS];
      int open_bit[CHANNELS], bit_ms[CHANNELS];
      bit [31:0] bit_sum[CHANNELS];
      int expected_channel[$], expected_sign[$];
      longint expected_end[$];
      int seen_channel[$], seen_sign[$];
      longint seen_end[$];
      int whole_dumps[int];
      longint stop;
      bit [63:0] applied;
      bit [31:0] status, bit_level;
      bit refused;

      // Place the sky and start the stream with sample 0 on IF phase 0
      reset_dut(4);
      rf.sample_number = 0;
      rf.satellites.delete();
      rf.band_limited = 0;
      rf.format = FORMAT_REAL;
      rf.if_hz = 4.092e6;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        starts[ch] = 1500 + 200 * ch + longint'(rng.below(150));
        place_bit_satellite(2 * ch + 3, real'(rng.range(-4000, 4000)), starts[ch]);
      end
      set_front_end(FORMAT_REAL, IF_STEP_4092);
      program_dump_lengths(lengths);
      write_reg("LOOP_BITSYNC_CONFIG", regs.put_field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                       regs.put_field("LOOP_BITSYNC_CONFIG_MARGIN", 1));
      write_reg("LOOP_BIT_FIFO_CONFIG", regs.put_field("LOOP_BIT_FIFO_CONFIG_LEVEL", CHANNELS));
      keep_popped = 1;
      stream_on = 1;
      wait_cycles(40);

      // Start every channel in track on its satellite's code epoch and carrier phase
      for (int ch = 0; ch < CHANNELS; ch++) begin
        command_t command;
        command = matched_start(64'(starts[ch] - 8), rf.satellites[ch]);
        command.profile = 2'(ch % NUM_PROFILES);
        command.carrier_phase = truth_carrier_phase(rf.satellites[ch], starts[ch]);
        checks++;
        if (command.start_index != 64'(starts[ch]) || command.start_index <= apply_index(now()) + 20)
          fail($sformatf("channel %0d start at %0d, planned %0d", ch, command.start_index, starts[ch]));
        issue(ch, command, refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", ch));
        hand_rates(ch, command);
        last_end[ch] = starts[ch] - 1;
        open_bit[ch] = 0;
        $display("[%0d] channel %0d on PRN %0d (%.1f dB-Hz, %.0f Hz), profile %0d with %0d ms dumps, start %0d",
                 now(), ch, rf.satellites[ch].prn, rf.satellites[ch].cn0_dbhz, rf.satellites[ch].doppler_hz,
                 command.profile, lengths[command.profile], starts[ch]);
      end

      // Track to the end of the first whole bit, 41 ms after each start
      stop = 0;
      foreach (starts[ch]) begin
        longint bit_end;
        bit_end = last_before(rf.satellites[ch], real'(3 * CODE_LENGTH * MS_PER_BIT));
        if (bit_end > stop) stop = bit_end;
      end
      while (next_index < 64'(stop + 2000)) begin
        wait_sample(next_index + 64'(SAMPLES_PER_MS));
        if (next_index % (10 * SAMPLES_PER_MS) < SAMPLES_PER_MS)
          $display("[%0d] %.1f ms of signal, %0d dumps", now(), real'(next_index) / real'(SAMPLES_PER_MS),
                   popped.size());
      end

      // Check the BIT_LEVEL source with every bit waiting, then pop the bits
      bit_level = 32'(regs.value("INT_BIT_LEVEL_MASK"));
      read_expect("LOOP_BIT_FIFO_STATUS", CHANNELS, "with every bit pushed");
      read_reg("INT_STATUS", status);
      expect_equal("BIT_LEVEL at the threshold", status & bit_level, bit_level);
      pop_bits(seen_channel, seen_sign, seen_end);
      write_reg("INT_STATUS", bit_level);
      read_reg("INT_STATUS", status);
      expect_equal("BIT_LEVEL after the pops and a W1C", status & bit_level, 0);

      // Stop the stream and compare the loop status with the last dump and update of each channel
      stream_on = 0;
      wait_cycles(2000);
      keep_popped = 0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int last_dump, last_update;
        last_dump = -1;
        last_update = -1;
        foreach (popped[k]) if (popped[k].channel == ch) last_dump = k;
        foreach (update_log[k]) if (int'(update_log[k].update.channel) == ch) last_update = k;
        checks++;
        if (last_dump < 0 || last_update < 0) begin
          fail($sformatf("channel %0d has no dump or update", ch));
          continue;
        end
        read_indexed("LOOP_CH_PROMPT_I", ch, status);
        expect_equal($sformatf("LOOP_CH_PROMPT_I_%0d", ch), status, $unsigned(popped[last_dump].dump.ip));
        read_indexed("LOOP_CH_PROMPT_Q", ch, status);
        expect_equal($sformatf("LOOP_CH_PROMPT_Q_%0d", ch), status, $unsigned(popped[last_dump].dump.qp));
        read_indexed("LOOP_CH_CARRIER_STEP", ch, status);
        expect_equal($sformatf("LOOP_CH_CARRIER_STEP_%0d", ch), status,
                     $unsigned(update_log[last_update].update.carrier_step));
        read_indexed("LOOP_CH_CODE_STEP", ch, status);
        expect_equal($sformatf("LOOP_CH_CODE_STEP_%0d", ch), status,
                     $unsigned(update_log[last_update].update.code_step));
      end

      // Check every dump against the bit edges of the truth and sum the expected bits
      foreach (popped[k]) begin
        int ch, length, span;
        dump_t dump;
        mrl_satellite satellite;
        ch = popped[k].channel;
        dump = popped[k].dump;
        if (ch >= CHANNELS) begin
          fail($sformatf("dump of idle channel %0d", ch));
          continue;
        end
        satellite = rf.satellites[ch];
        length = lengths[dump.profile];
        if (dump.bit_synced) begin
          real first_chips, last_chips;
          if (int'(dump.length_ms) == length) whole_dumps[length]++;
          first_chips = satellite.chips_at(last_end[ch] + 2);
          last_chips = satellite.chips_at(longint'(dump.sample_index) - 1);
          checks++;
          if ($floor(first_chips / real'(CODE_LENGTH * MS_PER_BIT)) !=
              $floor(last_chips / real'(CODE_LENGTH * MS_PER_BIT)))
            fail($sformatf("channel %0d dump of samples %0d to %0d holds a bit edge of PRN %0d", ch,
                           last_end[ch] + 1, dump.sample_index, satellite.prn));
          checks++;
          if ((int'(dump.ms_in_bit) + int'(dump.length_ms)) % length != 0)
            fail($sformatf("channel %0d dump at sample %0d ends off the %0d ms grid: %s", ch,
                           dump.sample_index, length, dump_text(dump)));
          span = int'($floor(last_chips / real'(CODE_LENGTH))) % MS_PER_BIT;
          checks++;
          if (span != (int'(dump.ms_in_bit) + int'(dump.length_ms) + MS_PER_BIT - 1) % MS_PER_BIT)
            fail($sformatf("channel %0d dump at sample %0d ends in ms %0d of the bit, truth %0d", ch,
                           dump.sample_index, (int'(dump.ms_in_bit) + int'(dump.length_ms) - 1) % MS_PER_BIT,
                           span));

          // Sum the bit as the loop engine must
          if (dump.ms_in_bit == 0) begin
            open_bit[ch] = 1;
            bit_sum[ch] = dump.ip;
            bit_ms[ch] = int'(dump.length_ms);
          end else if (open_bit[ch]) begin
            bit_sum[ch] += dump.ip;
            bit_ms[ch] += int'(dump.length_ms);
          end
          if (open_bit[ch] && int'(dump.ms_in_bit) + int'(dump.length_ms) == MS_PER_BIT) begin
            if (bit_ms[ch] == MS_PER_BIT) begin
              expected_channel.push_back(ch);
              expected_sign.push_back(int'(bit_sum[ch][31]));
              expected_end.push_back(longint'(dump.sample_index));
            end
            open_bit[ch] = 0;
          end
        end
        last_end[ch] = longint'(dump.sample_index);
      end

      // Check bit sync on the planted edge and whole dumps of every length
      for (int ch = 0; ch < CHANNELS; ch++) begin
        bit error;
        checks++;
        if (!corr.channels[ch].bit_synced) fail($sformatf("channel %0d never reached bit sync", ch));
        apb.read(regs.indexed("LOOP_CH_STATUS", ch), status, error);
        expect_equal($sformatf("LOOP_CH_STATUS_%0d BITSYNC_DONE", ch),
                     {error, regs.get_field("LOOP_CH_STATUS_BITSYNC_DONE", status)}, 1);
        expect_equal($sformatf("LOOP_CH_STATUS_%0d BITSYNC_BIN", ch),
                     regs.get_field("LOOP_CH_STATUS_BITSYNC_BIN", status), 1);
      end
      read_expect("LOOP_BIT_FIFO_STATUS", 0, "after the pops");
      read_expect("LOOP_BIT_FIFO_DROPPED", 0, "after the pops");
      foreach (update_log[k])
        if (update_log[k].update.kind == UPD_ALIGN) begin
          checks++;
          if (update_log[k].update.ms_offset != 1)
            fail($sformatf("channel %0d aligned on bin %0d, the planted edge is bin 1",
                           update_log[k].update.channel, update_log[k].update.ms_offset));
        end
      foreach (lengths[p]) begin
        checks++;
        if (!whole_dumps.exists(lengths[p])) fail($sformatf("no whole %0d ms dump after bit sync", lengths[p]));
        else $display("[%0d] %0d ms dumps after bit sync: %0d", now(), lengths[p], whole_dumps[lengths[p]]);
      end

      // Compare the bits of each channel with the dumps and with the generator
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int want[$], got[$];
        mrl_satellite satellite;
        satellite = rf.satellites[ch];
        foreach (expected_channel[k]) if (expected_channel[k] == ch) want.push_back(k);
        foreach (seen_channel[k]) if (seen_channel[k] == ch) got.push_back(k);
        checks++;
        if (got.size() != want.size() || want.size() == 0) begin
          fail($sformatf("channel %0d pushed %0d bits, its dumps end %0d", ch, got.size(), want.size()));
          continue;
        end
        foreach (want[j]) begin
          int bit_number, polarity;
          longint edge_number, truth_end;
          real residual;
          expect_equal($sformatf("channel %0d bit %0d end sample", ch, j), seen_end[got[j]], expected_end[want[j]]);
          expect_equal($sformatf("channel %0d bit %0d sign", ch, j), seen_sign[got[j]], expected_sign[want[j]]);
          edge_number = longint'($floor(satellite.chips_at(seen_end[got[j]]) / real'(CODE_LENGTH * MS_PER_BIT) + 0.5));
          truth_end = last_before(satellite, real'(edge_number * CODE_LENGTH * MS_PER_BIT));
          bit_number = int'((edge_number - 1) % satellite.data_bits.size());
          residual = carrier_residual(satellite, corr.channels[ch].carrier, longint'(next_index));
          polarity = ($cos(TWO_PI * residual) >= 0.0) ? 1 : -1;
          $display("[%0d] channel %0d bit %0d: end %0d (truth %0d), sign %0d (generator %0d), carrier error %.3f cycle",
                   now(), ch, bit_number, seen_end[got[j]], truth_end, seen_sign[got[j]],
                   satellite.data_bits[bit_number], residual);
          checks++;
          if (seen_end[got[j]] < truth_end - 1 || seen_end[got[j]] > truth_end + 1)
            fail($sformatf("channel %0d bit ends at sample %0d, generator edge after %0d", ch,
                           seen_end[got[j]], truth_end));
          checks++;
          if (seen_sign[got[j]] != int'(satellite.data_bits[bit_number] * polarity < 0))
            fail($sformatf("channel %0d bit %0d sign %0d, generator %0d, polarity %0d", ch, bit_number,
                           seen_sign[got[j]], satellite.data_bits[bit_number], polarity));
        end
      end
      expect_equal("dump errors", dump_errors, 0);
      expect_equal("dumps straddling a bit edge", straddles, 0);
      $display("[%0d] %0d bits compared over %.1f ms of signal", now(), seen_channel.size(),
               real'(next_index) / real'(SAMPLES_PER_MS));
    endtask

    // Find the first init of a channel and tag after a given cycle
    function int find_init(int ch, int tag, longint after);
      foreach (mrl_init_monitor_pkg::inits[k]) begin
        if (int'(mrl_init_monitor_pkg::inits[k].init.channel) == ch &&
            int'(mrl_init_monitor_pkg::inits[k].init.tag) == tag &&
            mrl_init_monitor_pkg::inits[k].cycle - origin > after)
          return k;
      end
      return -1;
    endfunction

    function int count_inits(int ch, longint after);
      int count;
      count = 0;
      foreach (mrl_init_monitor_pkg::inits[k])
        if (int'(mrl_init_monitor_pkg::inits[k].init.channel) == ch &&
            mrl_init_monitor_pkg::inits[k].cycle - origin > after)
          count++;
      return count;
    endfunction

    task read_tag(int ch, output int tag);
      bit [31:0] data;
      bit error;
      apb.read(regs.indexed("CH_STATUS", ch), data, error);
      if (error) fail($sformatf("CH_STATUS_%0d refused", ch));
      tag = int'(regs.get_field("CH_STATUS_TAG", data));
    endtask

    // A TRACK start hands its own rates to the loop engine
    task test_init_start();
      command_t commands[2];
      int tags[2];
      longint issued[2];
      bit [63:0] applied, last_start;
      bit refused;
      int found;
      longint limit;
      start_traffic(2);
      last_start = 0;

      // Start two channels without INIT_COMMIT
      for (int ch = 0; ch < 2; ch++) begin
        read_tag(ch, tags[ch]);
        commands[ch] = matched_start(apply_index(now()) + 64'd200, rf.satellites[ch]);
        if (commands[ch].carrier_step == 0) commands[ch].carrier_step = 32'd1000;
        issue(ch, commands[ch], refused, applied);
        issued[ch] = last_access();
        if (refused) fail($sformatf("start of channel %0d refused", ch));
        if (commands[ch].start_index > last_start) last_start = commands[ch].start_index;
        $display("[%0d] channel %0d started at sample %0d, carrier step %0d, code step 0x%08h", now(), ch,
                 commands[ch].start_index, $signed(commands[ch].carrier_step), commands[ch].code_step);
      end

      // Check the init each start sent
      wait_cycles(8);
      for (int ch = 0; ch < 2; ch++) begin
        found = find_init(ch, (tags[ch] + 1) & 32'hFFF, issued[ch] - 1);
        checks++;
        if (found < 0) begin
          fail($sformatf("no init for channel %0d with tag %0d after its start", ch, tags[ch] + 1));
          continue;
        end
        expect_equal($sformatf("channel %0d init carrier step", ch),
                     mrl_init_monitor_pkg::inits[found].init.carrier_step, $signed(commands[ch].carrier_step));
        expect_equal($sformatf("channel %0d init code step", ch),
                     mrl_init_monitor_pkg::inits[found].init.code_step, commands[ch].code_step);
        expect_equal($sformatf("channel %0d init cycle after the CMD_ISSUE access", ch),
                     mrl_init_monitor_pkg::inits[found].cycle - origin - issued[ch], 1);
      end
      checks++;
      if (mrl_init_monitor_pkg::bound_probes == 0) fail("the loop probe is not bound");

      // With zero gains the first update of each run repeats the starting rates
      limit = now() + 40 * SAMPLES_PER_MS;
      for (int ch = 0; ch < 2; ch++) begin
        found = -1;
        while (found < 0 && now() < limit) begin
          foreach (update_log[k])
            if (int'(update_log[k].update.channel) == ch && update_log[k].update.kind == UPD_RATES &&
                int'(update_log[k].update.tag) == ((tags[ch] + 1) & 32'hFFF)) begin
              found = k;
              break;
            end
          if (found < 0) wait_cycles(50);
        end
        checks++;
        if (found < 0) begin
          fail($sformatf("no rate update for channel %0d", ch));
          continue;
        end
        $display("[%0d] channel %0d first update: carrier step %0d, code step 0x%08h, apply sample %0d", now(), ch,
                 $signed(update_log[found].update.carrier_step), update_log[found].update.code_step,
                 update_log[found].update.apply_index);
        expect_equal($sformatf("channel %0d first update carrier step", ch),
                     $signed(update_log[found].update.carrier_step), $signed(commands[ch].carrier_step));
        expect_equal($sformatf("channel %0d first update code step", ch), update_log[found].update.code_step,
                     commands[ch].code_step);
      end

      // Let the channels run on the rates and compare their dumps
      wait_sample(last_start + 3 * SAMPLES_PER_MS);
      check_channel_status();
      checks++;
      if (dumps_checked < 4) fail($sformatf("only %0d dumps compared", dumps_checked));
      expect_equal("dump errors", dump_errors, 0);
    endtask

    // INIT_COMMIT is refused while the START of the same channel waits in its slot
    task test_init_commit_busy();
      command_t command;
      bit [63:0] applied;
      bit refused, error;
      int tag, ch, trial, expected_tag;
      longint w, c, apply_cycle, distance;
      int refused_at[int];
      int accepted_at[int];
      start_traffic(0);
      write_reg("LOOP_INIT_CARRIER_STEP", 32'hFFFF_F123);
      write_reg("LOOP_INIT_CODE_STEP", 32'h1000_0ABC);
      trial = 0;
      for (int gap = 0; gap < 6; gap++) begin
        for (int phase = 0; phase < 5; phase++) begin
          ch = trial % NUM_CHANNELS;
          trial++;
          read_tag(ch, tag);
          expected_tag = (tag + 1) & 32'hFFF;

          // Place the CMD_ISSUE access at a new strobe phase each time
          while ((now() - last_accept) % FRAME_CYCLES != phase) wait_cycles(1);
          command = random_start(apply_index(now()) + 64'd3000, ch + 1);
          issue(ch, command, refused, applied);
          w = last_access();
          if (refused) begin
            fail($sformatf("start of channel %0d refused", ch));
            continue;
          end

          // Send INIT_COMMIT 2 + gap cycles after the start
          if (gap > 0) wait_cycles(gap);
          regs.write("LOOP_INIT_COMMIT", regs.put_field("LOOP_INIT_COMMIT_CHANNEL", ch), error);
          c = last_access();
          wait_cycles(12);
          apply_cycle = stamp_of.exists(applied) ? stamp_of[applied] + 2 : -1;
          distance = apply_cycle - c;
          $display("[%0d] channel %0d: START in cycle %0d applies in cycle %0d, INIT_COMMIT in cycle %0d (%0d before), PSLVERR %b",
                   now(), ch, w, apply_cycle, c, distance, error);
          checks++;
          if (apply_cycle < 0) fail("apply sample of the START not seen");

          // Busy slot: refused and nothing sent besides the start's own init
          if (distance > 0) begin
            expect_equal($sformatf("INIT_COMMIT %0d cycles before the START applies, PSLVERR", distance), error, 1);
          end else if (distance < -1) begin
            expect_equal($sformatf("INIT_COMMIT %0d cycles after the START applies, PSLVERR", -distance), error, 0);
          end
          if (error) refused_at[int'(c - w)]++;
          else accepted_at[int'(c - w)]++;
          expect_equal($sformatf("channel %0d inits after the start (PSLVERR %b)", ch, error),
                       count_inits(ch, w - 1), error ? 1 : 2);
          if (!error) begin
            int found;
            found = find_init(ch, expected_tag, c - 1);
            checks++;
            if (found < 0 || mrl_init_monitor_pkg::inits[found].init.carrier_step != 32'hFFFF_F123 ||
                mrl_init_monitor_pkg::inits[found].init.code_step != 32'h1000_0ABC)
              fail($sformatf("accepted INIT_COMMIT on channel %0d sent no init with tag %0d and the INIT rates",
                             ch, expected_tag));
          end

          // Accept an INIT_COMMIT once the slot is free
          regs.write("LOOP_INIT_COMMIT", regs.put_field("LOOP_INIT_COMMIT_CHANNEL", ch), error);
          expect_equal("INIT_COMMIT with a free slot, PSLVERR", error, 0);
          wait_cycles(4);
          checks++;
          if (find_init(ch, expected_tag, last_access() - 1) < 0)
            fail($sformatf("INIT_COMMIT with a free slot sent no init for channel %0d", ch));
          idle_channel(ch);
          wait_cycles(30);
        end
      end
      foreach (refused_at[d]) $display("   INIT_COMMIT %0d cycles after CMD_ISSUE: refused %0d times", d, refused_at[d]);
      foreach (accepted_at[d]) $display("   INIT_COMMIT %0d cycles after CMD_ISSUE: accepted %0d times", d, accepted_at[d]);
      checks++;
      if (refused_at.size() == 0) fail("no INIT_COMMIT met a busy slot");
    endtask

    // Re-enable PPS while a pulse from before the disable is still high
    task test_pps_reenable();
      longint start, w, predicted, pulse_end, reported[$];
      int rises_before;
      bit error, expected;
      bit [31:0] data;
      bit [63:0] edge_cycle;
      longint mask;
      reset_dut(4);
      stream_on = 1;
      mask = regs.value("INT_PPS_MASK");
      write_reg("PPS_WIDTH", 1000);
      timing.pps_width = 1000;
      write_reg("PPS_GUARD", 16);
      timing.pps_guard = 16;
      pps_commit(0, 3000 * 65536 + 1234);

      // Enable with a first edge
      start = now() + 100;
      write_reg("PPS_START_LO", 32'(start));
      write_reg("PPS_START_HI", 0);
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("first enable PSLVERR", error, timing.write_pps_enable(1, start, last_access()));

      // Disable while o_pps is high
      while (pins.pps !== 1'b1) wait_cycles(1);
      wait_cycles(200);
      regs.write("PPS_CONTROL", 0, error);
      expect_equal("disable PSLVERR", error, 0);
      void'(timing.write_pps_enable(0, 0, 0));
      pulse_end = timing.pulse_end;
      $display("[%0d] disabled in cycle %0d, pulse ends in cycle %0d", now(), last_access(), pulse_end);

      // Refuse a start inside the pulse, then one on the guard boundary
      for (int attempt = 0; attempt < 2; attempt++) begin
        write_reg("PPS_START_HI", 0);
        predicted = last_access() + 4;
        start = attempt == 0 ? pulse_end - 100 : pulse_end + 16;
        write_reg("PPS_START_LO", 32'(start));
        regs.write("PPS_CONTROL", 1, error);
        w = last_access();
        expect_equal("enable access cycle", w, predicted);
        expected = timing.write_pps_enable(1, start, w);
        $display("[%0d] enable in cycle %0d with start %0d: PSLVERR %b, model %b", now(), w, start, error, expected);
        expect_equal($sformatf("enable with start %0d in the running pulse, PSLVERR", start), error, 1);
        expect_equal("model refusal", expected, 1);
        if (!error) begin
          write_reg("PPS_CONTROL", 0);
          void'(timing.write_pps_enable(0, 0, 0));
        end
      end
      read_reg("PPS_STATUS", data);
      expect_equal("PPS_STATUS SCHEDULED after refused enables", regs.get_field("PPS_STATUS_SCHEDULED", data), 0);

      // Accept the first start past the boundary
      write_reg("PPS_START_HI", 0);
      predicted = last_access() + 4;
      start = pulse_end + 17;
      write_reg("PPS_START_LO", 32'(start));
      regs.write("PPS_CONTROL", 1, error);
      w = last_access();
      expected = timing.write_pps_enable(1, start, w);
      $display("[%0d] enable in cycle %0d with start %0d: PSLVERR %b, model %b", now(), w, start, error, expected);
      expect_equal("enable just past the pulse and guard, PSLVERR", error, expected);
      expect_equal("model acceptance", expected, 0);
      write_reg("INT_STATUS", 32'(mask));
      rises_before = pps_rise_cycles.size();

      // Collect the reported edges over four periods, then stop and take the last one
      for (int poll = 0; poll < 2; poll++) begin
        while (poll == 1 || (timing.edges.size() < 6 && now() < start + 5 * 3001)) begin
          read_reg("INT_STATUS", data);
          if (data & 32'(mask)) begin
            write_reg("INT_STATUS", 32'(mask));
            regs.read64("PPS_EDGE", edge_cycle, error);
            reported.push_back(longint'(edge_cycle));
          end
          if (poll == 1) break;
          wait_cycles(100);
        end
        if (poll == 0) begin
          write_reg("PPS_CONTROL", 0);
          void'(timing.write_pps_enable(0, 0, 0));
          wait_cycles(1100);
        end
      end

      // Match every reported edge with a rising edge on the pin
      $display("[%0d] %0d edges reported, %0d rising edges on o_pps, %0d in the model", now(), reported.size(),
               pps_rise_cycles.size() - rises_before, timing.edges.size() - 1);
      expect_equal("reported edges against rising edges", reported.size(), pps_rise_cycles.size() - rises_before);
      expect_equal("rising edges against the model", pps_rise_cycles.size() - rises_before, timing.edges.size() - 1);
      foreach (reported[k]) begin
        checks++;
        if (rises_before + k >= pps_rise_cycles.size() || pps_rise_cycles[rises_before + k] != reported[k])
          fail($sformatf("reported edge %0d in cycle %0d is not a rising edge on o_pps", k, reported[k]));
        if (k + 1 < timing.edges.size())
          expect_equal($sformatf("edge %0d cycle against the model", k), reported[k], timing.edges[k + 1].edge_cycle);
      end
    endtask

    // Commit an offset that completes in cycle w. When the design refuses a commit that the model
    // applies, put the model back so that the later cases run on the design's schedule.
    task pps_offset_at(longint change, longint w, output bit error, output bit [79:0] target_at_commit);
      longint interval_before, offset_before;
      bit expected;
      write_reg("PPS_OFFSET_LO", change[31:0]);
      while (now() < w - 2 - COMMIT_WAIT_STATES) wait_cycles(1);
      regs.write("PPS_OFFSET_HI", 32'(change[47:32]), error);
      expect_equal("commit cycle", last_access(), w);
      target_at_commit = timing.target;
      interval_before = timing.interval;
      offset_before = timing.pps_offset;
      expected = judge_commit(1, change, last_access());
      checks++;
      if (error == expected) return;
      fail($sformatf("offset commit %0d in cycle %0d: PSLVERR %b, model %b", change, last_access(), error, expected));
      if (error) begin
        timing.target = target_at_commit;
        timing.interval = interval_before;
        timing.pps_offset = offset_before;
      end
    endtask

    // Check that the first rise of o_pps after cycle after is the expected edge, then read it back
    task pps_check_rise(longint after, longint expected_edge, string what);
      int found;
      while (now() < expected_edge + 10) wait_cycles(1);
      found = -1;
      foreach (pps_rise_cycles[k]) begin
        if (pps_rise_cycles[k] > after) begin
          found = k;
          break;
        end
      end
      checks++;
      if (found < 0) fail($sformatf("%s: no rise of o_pps after cycle %0d", what, after));
      else if (pps_rise_cycles[found] != expected_edge)
        fail($sformatf("%s: o_pps rose in cycle %0d, expected %0d", what, pps_rise_cycles[found], expected_edge));
      pps_check_last_edge();
    endtask

    // Offset commits that bring the next edge to 36 cycles after a running pulse, and commits beside
    // a pulse held from before a disable
    task test_pps_commit_beside_pulse();
      longint period, start, change, edge_cycle, expected_edge, pulse_end;
      bit [79:0] target_at_commit, moved;
      bit [79:0] moves[5];
      bit error;
      int refused;
      reset_dut(4);
      stream_on = 1;

      // Set a 20-cycle pulse, a 16-cycle guard and a period of 300.25 cycles
      write_reg("PPS_WIDTH", 20);
      timing.pps_width = 20;
      write_reg("PPS_GUARD", 16);
      timing.pps_guard = 16;
      period = 300 * 65536 + 16384;
      pps_commit(0, period);
      start = now() + 100;
      write_reg("PPS_START_LO", 32'(start));
      write_reg("PPS_START_HI", 0);
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable PSLVERR", error, timing.write_pps_enable(1, start, last_access()));

      // Leave 36 + delta cycles to the next edge by commits completing in edge cycle c, c + 1 or c + 2
      refused = 0;
      for (int quarter = 0; quarter < 8; quarter++) begin
        for (int lag = 0; lag < 3; lag++) begin
          edge_cycle = timing.ceil_cycle(timing.target);
          change = 36 * 65536 - period + 16384 * quarter;
          pps_offset_at(change, edge_cycle + lag, error, target_at_commit);
          moved = 80'($signed(81'(target_at_commit) + 81'(change)));
          expected_edge = timing.ceil_cycle(moved);
          $display("[%0d] delta %0d/4 cycle, commit in cycle c + %0d: PSLVERR %b, next edge due in cycle c + %0d",
                   now(), quarter, lag, error, expected_edge - edge_cycle);
          if (error) refused++;
          expect_equal($sformatf("commit of delta %0d/4 in cycle c + %0d, PSLVERR", quarter, lag), error, 0);
          checks++;
          if (expected_edge < edge_cycle + 36)
            fail($sformatf("moved edge in cycle c + %0d", expected_edge - edge_cycle));
          pps_check_next();
          pps_check_last_edge();
          pps_check_rise(edge_cycle, timing.ceil_cycle(timing.target), "edge after the commit");
        end
      end
      $display("[%0d] %0d of 24 commits beside the running pulse refused", now(), refused);

      // Stop between edges and lengthen the pulse to 1,000 cycles
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      while (pins.pps !== 1'b0) wait_cycles(1);
      write_reg("PPS_WIDTH", 1000);
      timing.pps_width = 1000;
      period = 3000 * 65536 + 32768;
      pps_commit(0, period);
      start = now() + 100;
      write_reg("PPS_START_LO", 32'(start));
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable with a 1,000-cycle pulse PSLVERR", error, timing.write_pps_enable(1, start, last_access()));

      // Disable 100 cycles into the pulse and enable again 200 cycles past its end and the guard
      while (pins.pps !== 1'b1) wait_cycles(1);
      wait_cycles(100);
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      pulse_end = timing.pulse_end;
      start = pulse_end + 16 + 200;
      write_reg("PPS_START_LO", 32'(start));
      regs.write("PPS_CONTROL", 1, error);
      expect_equal("enable past the held pulse PSLVERR", error, timing.write_pps_enable(1, start, last_access()));
      expect_equal("enable past the held pulse PSLVERR against the specification", error, 0);
      $display("[%0d] held pulse ends in cycle %0d, first edge at %0d", now(), pulse_end, start);

      // Move that edge into the pulse and to G - 1, G and G + 1 cycles after its last high cycle (all
      // refused), then one 2^-16 cycle past the bound, to G + 2 cycles after it (accepted)
      moves = '{
          80'(pulse_end - 300) << 16,
          80'(pulse_end + 16 - 2) << 16,
          80'(pulse_end + 16 - 1) << 16,
          80'(pulse_end + 16) << 16,
          (80'(pulse_end + 16) << 16) + 80'h1
      };
      foreach (moves[k]) begin
        longint beyond;
        change = longint'($signed(81'(moves[k]) - 81'(timing.target)));
        beyond = timing.ceil_cycle(moves[k]) - (pulse_end - 1) - 16;
        pps_offset_at(change, now() + 8, error, target_at_commit);
        $display("[%0d] commit in cycle %0d moving the edge to cycle %0d (last high cycle + G %s %0d): PSLVERR %b",
                 now(), last_access(), timing.ceil_cycle(moves[k]), beyond < 0 ? "-" : "+", beyond < 0 ? -beyond : beyond,
                 error);
        expect_equal($sformatf("commit of the edge to last high cycle + G %s %0d, PSLVERR", beyond < 0 ? "-" : "+",
                               beyond < 0 ? -beyond : beyond), error, k < 4);
        pps_check_next();
      end
      pps_check_rise(pulse_end - 1, pulse_end + 16 + 1, "edge after the held pulse");
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      expect_equal("rising edges on o_pps against the model", pps_rise_cycles.size(), timing.edges.size());
    endtask

    // Firmware commands during a handover
    task test_handover_cmd_refusal();
      bit [31:0] data;
      bit error, refused;
      bit [63:0] applied;
      longint limit;
      command_t command;
      ch_cmd_op_e ops[4];
      int ch;
      ch = 3;
      start_traffic(1);

      // Turn off the visit and dump checks because the model does not follow a handover start
      check_visits = 0;
      check_dumps = 0;

      // Search PRN 1 in one bin centred on its Doppler, with four non-coherent sums because one
      // 1 ms sum at 45 dB-Hz misses the ratio test in some scenes (seed 5 alone)
      write_reg("ACQ_PRN_MASK", 1);
      write_reg("ACQ_CONFIG", regs.put_field("ACQ_CONFIG_DOPPLER_STEP", 2) |
                regs.put_field("ACQ_CONFIG_NONCOHERENT_MINUS_ONE", 3) |
                regs.put_field("ACQ_CONFIG_REFINE_ENABLE", 1));
      write_reg("ACQ_CENTER", 32'($rtoi(rf.satellites[0].doppler_hz * 4294967296.0 / SAMPLE_RATE_HZ)));
      write_reg("ACQ_DETECT", regs.put_field("ACQ_DETECT_DETECT_RATIO", 48));
      write_reg("ACQ_CONTROL", regs.put_field("ACQ_CONTROL_START", 1));
      $display("[%0d] search of PRN 1 at %0.0f Hz started", now(), rf.satellites[0].doppler_hz);
      limit = now() + 1_000_000;
      do begin
        wait_cycles(500);
        read_reg("ACQ_STATUS", data);
      end while (regs.get_field("ACQ_STATUS_BUSY", data) && now() < limit);
      write_reg("ACQ_RESULT_PRN", 0);
      read_reg("ACQ_RESULT_FLAGS", data);
      $display("[%0d] search ended, result flags 0x%08h", now(), data);
      checks++;
      if (!regs.get_field("ACQ_RESULT_FLAGS_DETECTED", data) || !regs.get_field("ACQ_RESULT_FLAGS_REFINED", data)) begin
        fail("PRN 1 not detected and refined, so no handover can start");
        check_visits = 1;
        check_dumps = 1;
        return;
      end

      // Hand the result over to the channel
      write_reg("HO_TARGET", regs.put_field("HO_TARGET_PRN", 0) | regs.put_field("HO_TARGET_CHANNEL", ch));
      regs.write("HO_REQUEST", regs.put_field("HO_REQUEST_START", 1), error);
      expect_equal("HO_REQUEST PSLVERR", error, 0);
      wait_cycles(4);
      apb.read(regs.indexed("HO_CH_STATUS", ch), data, error);
      $display("[%0d] handover requested, HO_CH_STATUS 0x%08h", now(), data);
      checks++;
      if (regs.get_field("HO_CH_STATUS_STATE", data) == 0) fail("no handover in progress after the request");

      // Refuse every command but IDLE while the handover runs
      ops = '{CMD_START, CMD_RATES, CMD_PROFILE, CMD_SPACING};
      foreach (ops[k]) begin
        command = random_start(apply_index(now()) + 64'd500, 2);
        command.op = ops[k];
        issue(ch, command, refused, applied);
        apb.read(regs.indexed("HO_CH_STATUS", ch), data, error);
        $display("[%0d] %s during the handover: PSLVERR %b, state %0d", now(), ops[k].name(), refused,
                 regs.get_field("HO_CH_STATUS_STATE", data));
        expect_equal($sformatf("%s during a handover, PSLVERR", ops[k].name()), refused, 1);
        checks++;
        if (regs.get_field("HO_CH_STATUS_STATE", data) == 0) fail($sformatf("handover ended after %s", ops[k].name()));
        wait_cycles(200);
      end

      // Accept IDLE and end the handover
      command = '{op: CMD_IDLE, mode: MODE_IDLE, spacing: SPACING_HALF, default: 0};
      issue(ch, command, refused, applied);
      expect_equal("IDLE during a handover, PSLVERR", refused, 0);
      wait_cycles(100);
      apb.read(regs.indexed("HO_CH_STATUS", ch), data, error);
      $display("[%0d] after IDLE: HO_CH_STATUS 0x%08h", now(), data);
      expect_equal("handover state after IDLE", regs.get_field("HO_CH_STATUS_STATE", data), 0);
      expect_equal("handover outcome after IDLE (CANCELLED)", regs.get_field("HO_CH_STATUS_OUTCOME", data), 4);
      check_visits = 1;
      check_dumps = 1;
    endtask
    `include "dv/top/mrl_top_time_tests.svh"
    `include "dv/top/mrl_top_lock_tests.svh"
    `include "dv/top/mrl_top_reg_tests.svh"
  endclass

endpackage
