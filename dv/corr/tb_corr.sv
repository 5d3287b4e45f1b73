// Correlator unit testbench

`timescale 1ns / 1ns

module tb_corr
  import mrl_pkg::*;
  import mrl_corr_pkg::*;
  import mrl_corr_model_pkg::*;
  import mrl_corr_env_pkg::*;
#(
    parameter int NUM_CHANNELS_P = NUM_CHANNELS,
    parameter int NUM_LANES_P    = NUM_LANES
);

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam string SIZE = (NUM_CHANNELS_P == NUM_CHANNELS) ? "full" : "small";

  logic clk = 1'b0;
  always #5 clk = ~clk;

  mrl_corr_if bus (.clk(clk));

  // Device under test
  mrl_corr #(
      .NUM_CHANNELS_P(NUM_CHANNELS_P),
      .NUM_LANES_P   (NUM_LANES_P)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (bus.rst_n),
      .i_bb_valid        (bus.bb_valid),
      .i_bb              (bus.bb),
      .i_bb_index        (bus.bb_index),
      .i_epoch           (bus.epoch),
      .i_cmd_valid       (bus.cmd_valid),
      .i_cmd             (bus.cmd),
      .i_ffe_cmd_valid   (bus.ffe_cmd_valid),
      .i_ffe_cmd         (bus.ffe_cmd),
      .o_cmd_busy        (bus.cmd_busy[NUM_CHANNELS_P-1:0]),
      .i_loop_upd_valid  (bus.loop_upd_valid),
      .i_loop_upd        (bus.loop_upd),
      .i_ffe_upd_valid   (bus.ffe_upd_valid),
      .i_ffe_upd         (bus.ffe_upd),
      .o_mbox_track      (bus.mbox_track[NUM_CHANNELS_P-1:0]),
      .o_mbox_acquire    (bus.mbox_acquire[NUM_CHANNELS_P-1:0]),
      .i_loop_mbox_sel   (bus.loop_mbox_sel),
      .o_loop_mbox       (bus.loop_mbox),
      .i_loop_mbox_pop   (bus.loop_mbox_pop),
      .i_ffe_mbox_sel    (bus.ffe_mbox_sel),
      .o_ffe_mbox        (bus.ffe_mbox),
      .i_ffe_mbox_pop    (bus.ffe_mbox_pop),
      .o_ch_status       (bus.ch_status[NUM_CHANNELS_P-1:0]),
      .o_late_start      (bus.late_start[NUM_CHANNELS_P-1:0]),
      .o_went_idle       (bus.went_idle[NUM_CHANNELS_P-1:0]),
      .i_profile_dump_ms (bus.profile_dump_ms),
      .i_code_lock       (bus.code_lock[NUM_CHANNELS_P-1:0]),
      .i_carrier_lock    (bus.carrier_lock[NUM_CHANNELS_P-1:0]),
      .o_latch_done      (bus.latch_done),
      .o_latch_busy      (bus.latch_busy),
      .i_latch_release   (bus.latch_release),
      .i_latch_rd_channel(bus.latch_rd_channel),
      .o_latch_rd_data   (bus.latch_rd_data)
  );

  // Tie the unused channel bits of a small build
  if (NUM_CHANNELS_P < NUM_CHANNELS) begin : g_unused
    assign bus.cmd_busy[NUM_CHANNELS-1:NUM_CHANNELS_P]     = '0;
    assign bus.mbox_track[NUM_CHANNELS-1:NUM_CHANNELS_P]   = '0;
    assign bus.mbox_acquire[NUM_CHANNELS-1:NUM_CHANNELS_P] = '0;
    assign bus.ch_status[NUM_CHANNELS-1:NUM_CHANNELS_P]    = '0;
    assign bus.late_start[NUM_CHANNELS-1:NUM_CHANNELS_P]   = '0;
    assign bus.went_idle[NUM_CHANNELS-1:NUM_CHANNELS_P]    = '0;
  end

  // Copy the lane observation points
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_visit
    if (lane < NUM_LANES_P) begin : g_used
      assign bus.visit_valid[lane]   = dut.lane_visit_valid[lane];
      assign bus.visit_channel[lane] = dut.lane_visit_channel[lane];
      assign bus.visit_index[lane]   = dut.lane_visit_index[lane];
    end else begin : g_tied
      assign bus.visit_valid[lane]   = 1'b0;
      assign bus.visit_channel[lane] = '0;
      assign bus.visit_index[lane]   = '0;
    end
  end

  // Standalone code generator
  mrl_code_gen u_code_gen (
      .i_load   (bus.gen_load),
      .i_seed   (bus.gen_seed),
      .i_advance(bus.gen_advance),
      .i_g1     (bus.gen_g1),
      .i_g2     (bus.gen_g2),
      .i_window (bus.gen_window),
      .o_g1     (bus.gen_g1_next),
      .o_g2     (bus.gen_g2_next),
      .o_window (bus.gen_window_next)
  );

  // Stop a hung run
  longint watchdog = 0;
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("FAIL corr.watchdog_%s: no finish after %0d cycles", SIZE, WATCHDOG_CYCLES);
      $finish;
    end
  end

  int failures = 0;

  function automatic void report(string test, bit passed, string reason);
    if (passed) begin
      $display("PASS corr.%s", test);
    end else begin
      $display("FAIL corr.%s: %s", test, reason);
      failures++;
    end
  endfunction

  function automatic ch_cmd_t idle_command(int channel);
    ch_cmd_t command = '0;
    command.op = CMD_IDLE;
    command.channel = channel_t'(channel);
    return command;
  endfunction

  // Codes of all 32 PRNs and their cross-correlation
  task automatic test_codes();
    bit              reference       [1023];
    logic   [1022:0] codes           [  32];
    int              mismatches = 0;
    longint          count_low = 0;
    longint          count_mid = 0;
    longint          count_high = 0;
    longint          count_other = 0;
    longint          total;
    real             share_low;
    real             share_mid;
    real             share_high;
    logic   [   9:0] g1;
    logic   [   9:0] g2;
    logic   [   3:0] window;

    $display("corr.codes: generating 32 PRNs with mrl_code_gen");
    for (int prn = 1; prn <= 32; prn++) begin
      code_from_taps(prn, reference);
      bus.gen_load = 1'b1;
      bus.gen_advance = 1'b0;
      bus.gen_seed = g2_seed(5'(prn - 1));
      #1;
      g1 = bus.gen_g1_next;
      g2 = bus.gen_g2_next;
      window = bus.gen_window_next;
      bus.gen_load = 1'b0;
      bus.gen_advance = 1'b1;
      for (int k = 0; k < 1023; k++) begin
        codes[prn-1][k] = window[1];
        if (window[0] != reference[(k + 1022) % 1023] || window[1] != reference[k]
            || window[2] != reference[(k + 1) % 1023] || window[3] != reference[(k + 2) % 1023]) begin
          mismatches++;
        end
        bus.gen_g1 = g1;
        bus.gen_g2 = g2;
        bus.gen_window = window;
        #1;
        g1 = bus.gen_g1_next;
        g2 = bus.gen_g2_next;
        window = bus.gen_window_next;
      end
    end
    $display("corr.codes: %0d window bits differ from the tap-selected codes", mismatches);

    $display("corr.codes: correlating 496 pairs at 1023 shifts");
    for (int first = 0; first < 32; first++) begin
      for (int second = first + 1; second < 32; second++) begin
        logic [1022:0] shifted = codes[second];
        for (int shift = 0; shift < 1023; shift++) begin
          int value = 1023 - 2 * $countones(codes[first] ^ shifted);
          if (value == -65) count_low++;
          else if (value == -1) count_mid++;
          else if (value == 63) count_high++;
          else count_other++;
          shifted = {shifted[0], shifted[1022:1]};
        end
      end
    end
    total = count_low + count_mid + count_high + count_other;
    share_low = 100.0 * count_low / total;
    share_mid = 100.0 * count_mid / total;
    share_high = 100.0 * count_high / total;
    $display("corr.codes: -65 %0.2f%%, -1 %0.2f%%, 63 %0.2f%%, other %0d of %0d", share_low,
             share_mid, share_high, count_other, total);

    // The 12.5/75/12.5 split is rounded. A degree-10 Gold family gives 120, 767 and 136 of 1023
    // shifts (11.7, 75.0 and 13.3 percent), so each share is allowed 2 points around the figure.
    report("codes",
           mismatches == 0 && count_other == 0 && share_low > 10.5 && share_low < 14.5
           && share_mid > 73.0 && share_mid < 77.0 && share_high > 10.5 && share_high < 14.5,
           $sformatf(
           "%0d window mismatches, %0d other values, shares %0.2f/%0.2f/%0.2f",
           mismatches,
           count_other,
           share_low,
           share_mid,
           share_high
           ));
  endtask

  // Random channels, commands, updates and epochs
  task automatic test_random(longint unsigned seed, int cycles);
    corr_env env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "random", seed);
    $display("corr.random_%s: %0d channels on %0d lanes, %0d cycles", SIZE, NUM_CHANNELS_P,
             NUM_LANES_P, cycles);
    env.random_commands = 1;
    env.loop_updates = 1;
    env.stale_updates = 1;
    env.epochs = 1;
    env.frame_jitter = 1;
    env.reset(4);
    for (int part = 0; part < 4; part++) begin
      int lengths[7] = '{1, 2, 4, 5, 10, 20, 3};
      foreach (env.next_table[profile]) env.next_table[profile] = lengths[env.rng.below(7)];
      env.table_pending = 1;
      env.run(cycles / 4);
      $display("corr.random_%s: cycle %0d, %0d dumps, %0d records, %0d errors", SIZE,
               env.cycle_count, env.dumps_checked, env.records_checked, env.errors);
    end
    env.drain();
    $display("corr.random_%s: %0d dumps and %0d records checked, %0d epochs, %0d visits", SIZE,
             env.dumps_checked, env.records_checked, env.epochs_taken, env.visits_checked);
    $display("corr.random_%s: %s", SIZE, env.feature_counts());
    report($sformatf("random_%s", SIZE),
           env.errors == 0 && env.dumps_checked > 15 * NUM_CHANNELS_P && env.records_checked > 50,
           $sformatf(
           "%0d errors, %0d dumps, %0d records", env.errors, env.dumps_checked, env.records_checked
           ));
  endtask

  // Bit sync, long dumps and profile changes in the middle of a bit
  task automatic test_bit_sync();
    corr_env env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "bit_sync", 64'd31);
    ch_cmd_t command;
    int      long_dumps = 0;
    int      edge_profiles = 0;
    $display("corr.bit_sync_%s: channels tracking with alignments and profile changes", SIZE);
    env.loop_updates = 1;
    env.epochs = 1;
    env.dump_table = '{2, 5, 10, 20};
    env.fast_per_mille = 1000;
    env.reset(4);
    for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
      command = env.random_start(ch);
      command.mode = MODE_TRACK;
      command.start_index = 30;
      command.code_step = 32'hF000_0000 + 32'(ch) * 32'h0010_0000;
      env.directed.push_back(command);
    end
    for (int round = 0; round < 40; round++) begin
      env.run(8000);
      command = env.random_start(env.rng.below(NUM_CHANNELS_P));
      command.op = CMD_PROFILE;
      env.directed.push_back(command);
    end
    env.drain();
    foreach (env.models[ch]) begin
      long_dumps += env.models[ch].long_dumps;
      edge_profiles += env.models[ch].edge_profiles;
    end
    $display("corr.bit_sync_%s: %0d dumps checked, %s", SIZE, env.dumps_checked,
             env.feature_counts());
    report($sformatf("bit_sync_%s", SIZE),
           env.errors == 0 && long_dumps > 3 * NUM_CHANNELS_P && edge_profiles > 5, $sformatf(
           "%0d errors, %0d long dumps, %0d profile changes at a bit edge",
           env.errors,
           long_dumps,
           edge_profiles
           ));
  endtask

  // Reset in the middle of traffic
  task automatic test_reset();
    corr_env env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "reset", 64'd77);
    bit quiet;
    ch_cmd_t command;
    $display("corr.reset_%s: traffic, reset, traffic", SIZE);
    env.random_commands = 1;
    env.loop_updates = 1;
    env.epochs = 1;
    env.reset(4);
    env.run(30_000);
    $display("corr.reset_%s: reset at cycle %0d with %0d dumps checked", SIZE, env.cycle_count,
             env.dumps_checked);
    env.reset(3);

    // Check the outputs in the first cycle after reset
    #1;
    quiet = bus.cmd_busy == '0 && bus.mbox_track == '0 && bus.mbox_acquire == '0
            && !bus.latch_busy && !bus.latch_done;
    for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
      quiet &= bus.ch_status[ch] == '0;
    end
    if (!quiet) env.error("outputs not idle after reset");

    // Start a channel in the first cycle after reset
    command = env.random_start(0);
    command.start_index = 12;
    env.directed.push_back(command);
    env.run(30_000);
    env.drain();
    $display("corr.reset_%s: %0d dumps and %0d records checked", SIZE, env.dumps_checked,
             env.records_checked);
    report($sformatf("reset_%s", SIZE), env.errors == 0 && env.dumps_checked > NUM_CHANNELS_P,
           $sformatf("%0d errors", env.errors));
  endtask

  // Idle and restart one channel with a dump and an update in flight
  task automatic test_restart();
    corr_env  env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "restart", 64'd5);
    int       target = NUM_LANES_P + 1;
    ch_cmd_t  command;
    ch_upd_t  update;
    run_tag_t old_tag;
    int       dropped;
    int       dumps_before;
    bit       pending_seen = 0;
    bit       flight_seen = 0;

    $display("corr.restart: channel %0d is idled and restarted while the others track", target);
    env.loop_updates = 1;
    env.epochs = 1;
    env.reset(4);
    for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
      command = env.random_start(ch);
      command.mode = MODE_TRACK;
      command.start_index = 30;
      env.directed.push_back(command);
    end
    env.run(20_000);

    // Idle with a pending dump and a scheduled update
    env.pop_stall[target] = 1'b1;
    while (!bus.mbox_track[target] && env.cycle_count < 200_000) env.step();
    pending_seen = bus.mbox_track[target];
    update = '0;
    update.kind = UPD_RATES;
    update.channel = channel_t'(target);
    update.tag = env.models[target].tag;
    update.apply_index = env.next_index + 3000;
    update.code_step = 32'h7000_0000;
    env.directed_updates.push_back(update);
    env.step();
    env.step();
    pending_seen &= env.models[target].rate_valid;
    env.directed.push_back(idle_command(target));
    env.run(12);
    env.pop_stall[target] = 1'b0;
    $display("corr.restart: pending dump and update cleared by idle: %0d", pending_seen);

    // Restart and send an update with the old tag
    old_tag = update.tag;
    command = env.random_start(target);
    command.mode = MODE_TRACK;
    command.start_index = env.next_index + 20;
    env.directed.push_back(command);
    env.run(200);
    dropped = env.models[target].updates_dropped;
    update.tag = old_tag;
    update.apply_index = env.next_index + 500;
    env.directed_updates.push_back(update);
    env.run(20_000);
    pending_seen &= env.models[target].updates_dropped == dropped + 1;

    // Idle while a dump is still in the lane pipeline
    dumps_before = env.models[target].dumps_made;
    while (env.models[target].dumps_made == dumps_before && env.cycle_count < 400_000) env.step();
    flight_seen = env.frame_last_cycle && env.models[target].dumps_made == dumps_before + 1;
    update.tag = env.models[target].tag;
    update.apply_index = env.next_index + 2000;
    env.directed_updates.push_back(update);
    env.directed.push_back(idle_command(target));
    env.run(12);
    flight_seen &= !env.models[target].rate_valid && env.models[target].mode == MODE_IDLE;
    $display("corr.restart: idle with a dump in flight: %0d", flight_seen);
    command = env.random_start(target);
    command.start_index = env.next_index + 20;
    env.directed.push_back(command);
    env.run(20_000);
    env.drain();
    $display("corr.restart: %0d dumps checked, %0d errors", env.dumps_checked, env.errors);
    report("restart", env.errors == 0 && pending_seen && flight_seen, $sformatf(
           "%0d errors, pending case %0d, in-flight case %0d", env.errors, pending_seen, flight_seen
           ));
  endtask

  // Restart a channel between a handover start and its weak verdict
  task automatic test_stale_idle();
    corr_env  env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "stale_idle", 64'd7);
    int       target = 2 * NUM_LANES_P + 3;
    ch_cmd_t  command;
    ch_cmd_t  weak_idle;
    run_tag_t handover_tag;
    bit       restart_kept;
    bit       late_kept;
    bit       current_taken;

    $display("corr.stale_idle: channel %0d is restarted under a handover while the others track",
             target);
    env.epochs = 1;
    env.reset(4);
    for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
      command = env.random_start(ch);
      command.mode = ch == target ? MODE_ACQUIRE : MODE_TRACK;
      command.start_index = 30;
      env.directed.push_back(command);
    end
    env.run(20_000);
    handover_tag = env.models[target].tag;
    weak_idle = idle_command(target);
    weak_idle.tag_valid = 1'b1;
    weak_idle.tag = handover_tag;

    // Send the weak verdict in the frame start that applies the firmware idle
    env.directed.push_back(idle_command(target));
    while (env.directed.size() > 0) env.step();
    env.directed_ffe.push_back(weak_idle);
    command = env.random_start(target);
    command.mode = MODE_TRACK;
    command.start_index = env.next_index + 40;
    env.directed.push_back(command);
    env.run(20_000);
    restart_kept = env.models[target].running && env.models[target].commands_dropped == 1
                   && bus.ch_status[target].mode == MODE_TRACK;
    $display("corr.stale_idle: verdict in the idle's frame start dropped, new run kept: %0d",
             restart_kept);

    // Send the weak verdict long after the restart
    env.directed_ffe.push_back(weak_idle);
    env.run(20_000);
    late_kept = env.models[target].running && env.models[target].commands_dropped == 2
                && bus.ch_status[target].mode == MODE_TRACK;
    $display("corr.stale_idle: verdict after the restart dropped, new run kept: %0d", late_kept);

    // Send an idle tagged with the current run
    weak_idle.tag = env.models[target].tag;
    env.directed_ffe.push_back(weak_idle);
    env.run(200);
    current_taken = env.models[target].mode == MODE_IDLE && bus.ch_status[target].mode == MODE_IDLE;
    $display("corr.stale_idle: idle tagged with the current run taken: %0d", current_taken);
    env.drain();
    $display("corr.stale_idle: %0d dumps checked, %0d errors", env.dumps_checked, env.errors);
    report("stale_idle", env.errors == 0 && restart_kept && late_kept && current_taken, $sformatf(
           "%0d errors, restart case %0d, late case %0d, current case %0d", env.errors,
           restart_kept, late_kept, current_taken));
  endtask

  // Early minus late against a band-limited code near zero Doppler
  task automatic test_sweep();
    localparam int POINTS = 64;
    localparam int TAPS = 24;
    localparam longint unsigned STEP_UNITS = 64'h0100_0000;
    corr_env env = new(bus, NUM_CHANNELS_P, NUM_LANES_P, "sweep", 64'd9);
    bit      chips                                                       [    1023];
    real     filter                                                      [2*TAPS+1];
    real     shaped                                                      [      ];
    real     peak = 0.0;
    int      length = SAMPLES_PER_MS + 64;
    longint  difference                                                  [  POINTS];
    longint  point_difference                                            [  POINTS];
    int      flat = 0;
    int      point_flat = 0;
    int      reversals = 0;
    int      fine_flat = 0;
    ch_cmd_t command;

    $display("corr.sweep: building a 2 MHz band-limited PRN 1 signal");
    code_from_taps(1, chips);
    for (int tap = -TAPS; tap <= TAPS; tap++) begin
      real x = 2.0 * 1.0e6 / 16.368e6 * tap;
      real sinc = (tap == 0) ? 1.0 : $sin(3.14159265358979 * x) / (3.14159265358979 * x);
      real hamming = 0.54 + 0.46 * $cos(3.14159265358979 * tap / TAPS);
      filter[tap+TAPS] = sinc * hamming;
    end
    shaped = new[length];
    for (int n = 0; n < length; n++) begin
      real sum = 0.0;
      for (int tap = -TAPS; tap <= TAPS; tap++) begin
        int position = n - tap + 8;
        int chip = ((position >= 0 ? position : position - 15) / 16) % 1023;
        if (chip < 0) chip += 1023;
        sum += filter[tap+TAPS] * (chips[chip] ? -1.0 : 1.0);
      end
      shaped[n] = sum;
      if (sum > peak) peak = sum;
      if (-sum > peak) peak = -sum;
    end
    env.signal_i = new[length];
    for (int n = 0; n < length; n++) env.signal_i[n] = $rtoi(shaped[n] * 6.4 / peak + 7.5) - 7;
    env.use_signal = 1;
    env.dump_table = '{1, 1, 1, 1};
    env.reset(4);

    for (int run = 0; run < POINTS / NUM_CHANNELS_P; run++) begin
      env.signal_start = env.next_index + 30;
      for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
        int point = run * NUM_CHANNELS_P + ch;
        command = '0;
        command.op = CMD_START;
        command.channel = channel_t'(ch);
        command.mode = MODE_ACQUIRE;
        command.g2_seed = g2_seed(5'd0);
        command.start_index = env.signal_start;
        command.code_phase = 32'(64'h8000_0000 + STEP_UNITS * point - STEP_UNITS * POINTS / 2);
        command.code_step = CODE_STEP_NOMINAL;
        command.spacing = SPACING_TENTH;
        env.directed.push_back(command);
      end
      while (env.next_index < env.signal_start + SAMPLES_PER_MS + 8) env.step();
      for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
        int point = run * NUM_CHANNELS_P + ch;
        if (env.observed[ch].size() == 0) begin
          env.error($sformatf("no dump at point %0d", point));
          difference[point] = 0;
        end else begin
          difference[point] = longint'(env.observed[ch][0].ie) - longint'(env.observed[ch][0].il);
        end
        env.observed[ch].delete();
        env.directed.push_back(idle_command(ch));
      end
      env.run(20);
      $display("corr.sweep: run %0d of %0d done", run + 1, POINTS / NUM_CHANNELS_P);
    end

    // Step the phase by 1/1024 chip and watch each sum
    env.signal_start = env.next_index + 30;
    for (int ch = 0; ch < NUM_CHANNELS_P; ch++) begin
      command = '0;
      command.op = CMD_START;
      command.channel = channel_t'(ch);
      command.mode = MODE_ACQUIRE;
      command.g2_seed = g2_seed(5'd0);
      command.start_index = env.signal_start;
      command.code_phase = 32'(64'h8000_0000 + (STEP_UNITS >> 2) * ch);
      command.code_step = CODE_STEP_NOMINAL;
      command.spacing = SPACING_TENTH;
      env.directed.push_back(command);
    end
    while (env.next_index < env.signal_start + SAMPLES_PER_MS + 8) env.step();
    for (int ch = 1; ch < NUM_CHANNELS_P; ch++) begin
      if (env.observed[ch].size() == 0 || env.observed[ch-1].size() == 0) begin
        env.error("no dump in the fine sweep");
      end else begin
        fine_flat += int'(env.observed[ch][0].ie == env.observed[ch-1][0].ie);
        fine_flat += int'(env.observed[ch][0].ip == env.observed[ch-1][0].ip);
        fine_flat += int'(env.observed[ch][0].il == env.observed[ch-1][0].il);
      end
    end
    $display("corr.sweep: %0d unchanged E, P or L sums in %0d steps of 1/1024 chip", fine_flat,
             NUM_CHANNELS_P - 1);
    env.drain();

    // Point-sampled replicas on the same signal, for comparison
    for (int point = 0; point < POINTS; point++) begin
      longint sum = 0;
      real    offset = 0.5 + (real'(point) - POINTS / 2) / 256.0;
      for (int n = 0; n < SAMPLES_PER_MS - 16; n++) begin
        real early = offset + n / 16.0 + 0.05;
        real late = offset + n / 16.0 - 0.05;
        int  early_chip = $floor(early);
        int  late_chip = $floor(late);
        int  early_value = chips[early_chip%1023] ? -64 : 64;
        int  late_value = chips[(late_chip+1023)%1023] ? -64 : 64;
        sum += 2 * env.signal_i[n] * (early_value - late_value);
      end
      point_difference[point] = sum;
    end

    for (int point = 1; point < POINTS; point++) begin
      if (difference[point] == difference[point-1]) flat++;
      if (point_difference[point] == point_difference[point-1]) point_flat++;
      if (point > 1 && (difference[point] - difference[point-1])
                       * (difference[point-1] - difference[point-2]) < 0)
        reversals++;
    end
    $display("corr.sweep: E-L from %0d to %0d over %0d steps of 1/256 chip", difference[0],
             difference[POINTS-1], POINTS - 1);
    $display("corr.sweep: flat steps %0d (point-sampled replica: %0d), slope reversals %0d", flat,
             point_flat, reversals);
    report("sweep", env.errors == 0 && flat == 0 && fine_flat == 0, $sformatf(
           "%0d errors, %0d flat steps, %0d unchanged fine sums", env.errors, flat, fine_flat));
  endtask

  initial begin
    bus.rst_n = 1'b0;
    bus.gen_load = 1'b0;
    bus.gen_advance = 1'b0;
    bus.gen_seed = '0;
    bus.gen_g1 = '0;
    bus.gen_g2 = '0;
    bus.gen_window = '0;
    bus.loop_mbox_sel = '0;
    bus.ffe_mbox_sel = '0;
    bus.latch_rd_channel = '0;
    bus.bb = '0;
    bus.bb_index = '0;
    bus.cmd = '0;
    bus.ffe_cmd = '0;
    bus.loop_upd = '0;
    bus.ffe_upd = '0;
    if (NUM_CHANNELS_P == NUM_CHANNELS) begin
      test_codes();
      test_sweep();
      test_restart();
      test_stale_idle();
    end
    test_bit_sync();
    test_random(64'd1234, (NUM_CHANNELS_P == NUM_CHANNELS) ? 400_000 : 800_000);
    test_reset();
    $display("corr.%s: %0d failed", SIZE, failures);
    $finish;
  end

endmodule
