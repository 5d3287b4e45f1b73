// Handover tests

class FfeTests;
  FfeBench bench;
  FfeRandom scene;
  string test_name;
  real lowest_correlation = 1.0;
  int float_passed;
  real error_sum;
  int product_passed;
  int only_shipped;
  int only_product;
  real product_square;
  real product_worst;

  // Run the directed tests well above the detection level, so that a 20 Hz miss there points at
  // the arithmetic and not at a noise draw
  static real DIRECTED_CN0 = 50.0;

  function new(FfeBench handle);
    bench = handle;
    scene = new(64'd20261220);
  endfunction

  // Acquisition entry and signal for one satellite
  function FfeSignal make_signal(real cn0, real doppler, real residual, real epoch_offset,
                                 sample_index_t snap, output mrl_acq_pkg::acq_result_t entry);
    FfeSignal signal;
    real carrier, position, delta, magnitude;
    longint peak_index;
    carrier = doppler * 4294967296.0 / 16.368e6;
    signal = new(cn0, carrier, real'(snap) + epoch_offset);
    signal.phase = scene.uniform();
    signal.bit_sign = scene.below(2) == 0 ? 1 : -1;

    // Peak on the 2.048 Msps grid and its two neighbours on the correlation triangle
    position = epoch_offset * 128.0 / 1023.0;
    peak_index = longint'($floor(position + 0.5));
    delta = position - real'(peak_index);
    magnitude = 40000.0;
    entry = '0;
    entry.valid = 1;
    entry.detected = 1;
    entry.refined = 1;
    entry.code_phase = 11'(peak_index);
    entry.frequency = 32'(longint'($floor((doppler - residual) * 4294967296.0 / 16.368e6 + 0.5)));
    entry.peak = 32'(longint'(triangle(magnitude, delta)));
    entry.peak_before = 32'(longint'(triangle(magnitude, 1.0 + delta)));
    entry.peak_after = 32'(longint'(triangle(magnitude, 1.0 - delta)));
    entry.second_peak = entry.peak / 8;
    entry.snap_start_index = snap;
    return signal;
  endfunction

  static function real triangle(real magnitude, real distance);
    real level;
    if (distance < 0.0) distance = -distance;
    level = 1.0 - distance / 2.002;
    if (level < 0.0) level = 0.0;
    return $floor(magnitude * level * magnitude * level + 0.5);
  endfunction

  function mrl_ffe_pkg::ffe_cfg_t target(int prn, int ch, int lead);
    mrl_ffe_pkg::ffe_cfg_t value = '0;
    value.prn = 5'(prn);
    value.channel = 4'(ch);
    value.spacing = spacing_e'(scene.below(3));
    value.profile = 2'(scene.below(4));
    value.min_lead = 16'(lead);
    value.power_threshold = bench.cfg.power_threshold;
    return value;
  endfunction

  // Request a handover that must be accepted
  task start(int prn, int ch, int lead, FfeSignal signal, mrl_acq_pkg::acq_result_t entry);
    mrl_ffe_pkg::ffe_refusal_e refusal;
    bit accepted;
    bench.request(target(prn, ch, lead), entry, signal, 1000, refusal, accepted);
    bench.check(accepted, $sformatf("request for channel %0d refused with %s", ch, refusal.name()));
  endtask

  // Request a handover that must be refused for a given reason
  task refuse(string label, mrl_ffe_pkg::ffe_cfg_t value, mrl_acq_pkg::acq_result_t entry,
              mrl_ffe_pkg::ffe_refusal_e expected);
    mrl_ffe_pkg::ffe_refusal_e refusal;
    bit accepted;
    bench.request(value, entry, null, 0, refusal, accepted);
    $display("- %s: %s", label, refusal.name());
    bench.check(!accepted && refusal == expected, $sformatf("%s: refusal %s, expected %s", label,
                                                            refusal.name(), expected.name()));
  endtask

  // Random satellite for a channel, snapshot up to 40 ms old
  function FfeSignal random_signal(real cn0, output mrl_acq_pkg::acq_result_t entry);
    sample_index_t now, snap;
    now = bench.next_sample;
    snap = now - sample_index_t'(scene.below(650_000)) - 20_000;
    return make_signal(cn0, scene.range(-5000.0, 5000.0), scene.range(-100.0, 100.0),
                       scene.range(0.0, 16368.0), snap, entry);
  endfunction

  // Put the data bit edge on the epoch that ends sum k - 1 of the run
  function void edge_before_sum(int ch, int k);
    FfeRun run = bench.runs[ch];
    if (run == null || run.signal == null) return;
    run.signal.edge_after(longint'(run.expected_cmd.start_index) + longint'(k) * 16368 - 8);
  endfunction

  function void finish(string name, bit passed, string reason);
    if (bench.errors != 0) begin
      passed = 0;
      reason = $sformatf("%0d bench errors over %0d checks", bench.errors, bench.checks);
    end
    $display("- %0d handovers finished, %0d checks, %0d errors, epoch search up to %0d periods",
             bench.finished.size(), bench.checks, bench.errors, bench.most_epoch_steps);
    if (passed) $display("PASS ffe.%s", name);
    else $display("FAIL ffe.%s: %s", name, reason);
  endfunction

  task run(string name);
    test_name = name;
    bench.index_base = 64'h0000_0002_4000_0000;
    bench.reset(10);
    bench.wait_cycles(20);
    case (name)
      "handover_rate": handover_rate();
      "handover_stats": handover_stats();
      "sweep_low": handover_sweep("sweep_low", 35.0, 38.0);
      "sweep_high": handover_sweep("sweep_high", 40.0, 45.0);
      "bit_edge": bit_edge();
      "residual_200": residual_200();
      "code_wrap": code_wrap();
      "refusals": refusals();
      "weak": weak_signal();
      "reset_threshold": reset_threshold();
      "restart_weak": restart_weak();
      "idle_cancel": idle_cancel();
      "many": many();
      "doppler_limit": doppler_limit();
      "foreign_dumps": foreign_dumps();
      "reset": reset_test();
      "late_start": late_start("late_start");
      "late_outcome": late_start("late_outcome");
      default: $display("FAIL ffe.%s: no such test", name);
    endcase
  endtask

  // Floating-point estimate from the same five sums, to separate the noise from the arithmetic
  static function real float_error(FfeRun run);
    real phase[5], difference[4], sorted[4], median, weighted, frequency;
    foreach (phase[k]) phase[k] = $atan2(real'(run.sums[k].qp), real'(run.sums[k].ip));
    foreach (difference[k]) begin
      difference[k] = phase[k+1] - phase[k];
      while (difference[k] > PI) difference[k] -= 2.0 * PI;
      while (difference[k] <= -PI) difference[k] += 2.0 * PI;
      sorted[k] = difference[k];
    end
    sorted.sort();
    median = (sorted[1] + sorted[2]) / 2.0;
    foreach (difference[k]) begin
      if (difference[k] - median > PI / 2.0) difference[k] -= PI;
      else if (difference[k] - median < -PI / 2.0) difference[k] += PI;
    end
    weighted = 2.0 * difference[0] + 3.0 * difference[1] + 3.0 * difference[2] + 2.0 * difference[3];
    frequency = real'(run.entry.frequency) * 16.368e6 / 4294967296.0 + weighted / 10.0 / (2.0 * PI)
        * 1000.0;
    return frequency - run.signal.carrier * 16.368e6 / 4294967296.0;
  endfunction

  // Run trials in batches of 16 channels and count those within 20 Hz
  task trials(real cn0, int count, output int passed, output real rms, output real worst);
    int done_count, batch;
    real error, sum_square;
    bit timed_out;
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    passed = 0;
    sum_square = 0.0;
    worst = 0.0;
    done_count = 0;
    float_passed = 0;
    error_sum = 0.0;
    product_passed = 0;
    only_shipped = 0;
    only_product = 0;
    product_square = 0.0;
    product_worst = 0.0;
    while (done_count < count) begin
      batch = count - done_count > NUM_CHANNELS ? NUM_CHANNELS : count - done_count;
      bench.finished.delete();
      for (int ch = 0; ch < batch; ch++) begin
        signal = random_signal(cn0, entry);
        start((done_count + ch) % PRN_COUNT, ch, 1024, signal, entry);
        edge_before_sum(ch, int'(scene.below(20)));
      end
      bench.wait_runs(800_000, timed_out);
      foreach (bench.finished[index]) begin
        FfeRun run = bench.finished[index];
        error = run.outcome == mrl_ffe_pkg::OUTCOME_DONE ? run.frequency_error : 1.0e6;
        if (error < 0.0) error = -error;
        if (error <= 20.0) passed++;
        if (run.outcome == mrl_ffe_pkg::OUTCOME_DONE) begin
          sum_square += error * error;
          error_sum += run.frequency_error;
        end

        // Score the summed-product estimate of the same five sums
        if (run.outcome == mrl_ffe_pkg::OUTCOME_DONE && run.judged) begin
          real product_error = (real'(run.refined.product_carrier_step) - run.signal.carrier)
              * 16.368e6 / 4294967296.0;
          bit product_within = product_error <= 20.0 && product_error >= -20.0;
          product_square += product_error * product_error;
          if (product_error > product_worst) product_worst = product_error;
          if (-product_error > product_worst) product_worst = -product_error;
          if (product_within) product_passed++;
          if (error <= 20.0 && !product_within) only_shipped++;
          if (error > 20.0 && product_within) only_product++;
        end
        if (run.signal != null && run.sums.size() == 5) begin
          real reference = float_error(run);
          if (reference <= 20.0 && reference >= -20.0) float_passed++;
        end
        if (error > worst) worst = error;
        if (run.signal != null) begin
          real level = run.signal.correlation(run.expected_cmd, longint'(run.expected_cmd.start_index)
                                              + 40_000, 0.0);
          if (level < lowest_correlation) lowest_correlation = level;
        end
      end
      bench.clear_channels();
      done_count += batch;
      $display("- %0.0f dB-Hz: %0d of %0d trials done, %0d within 20 Hz", cn0, done_count, count,
               passed);
    end
    rms = $sqrt(sum_square / real'(count));
  endtask

  task handover_rate();
    int passed;
    real rms, worst;
    trials(42.0, 100, passed, rms, worst);
    $display("- lowest prompt correlation after the start %0.3f", lowest_correlation);
    $display("- figure: 42 dB-Hz, %0d of 100 within 20 Hz, rms %0.1f Hz, worst %0.1f Hz", passed,
             rms, worst);
    $display("- mean error %0.2f Hz, floating-point estimate from the same sums %0d of 100 within 20 Hz",
             error_sum / 100.0, float_passed);
    finish("handover_rate", passed >= 95, $sformatf("%0d of 100 trials within 20 Hz", passed));
  endtask

  // Same trials with fresh seeds, scored with the shipped estimate and with the summed products
  task handover_stats();
    int passed, count;
    longint unsigned seed;
    real rms, worst;
    if (!$value$plusargs("seed=%d", seed)) begin
      finish("handover_stats", 0, "no +seed given, so the seeds would not be fresh");
      return;
    end
    if (!$value$plusargs("trials=%d", count)) count = 1000;
    scene = new(seed);
    bench.random = new(seed ^ 64'h5DEE_CE66_D1CE_5EED);
    $display("- seed %0d, %0d trials at 42 dB-Hz", seed, count);
    trials(42.0, count, passed, rms, worst);
    $display("- figure: shipped estimate, 42 dB-Hz, %0d of %0d within 20 Hz, rms %0.1f Hz, worst %0.1f Hz",
             passed, count, rms, worst);
    $display("- figure: summed products, 42 dB-Hz, %0d of %0d within 20 Hz, rms %0.1f Hz, worst %0.1f Hz",
             product_passed, count, $sqrt(product_square / real'(count)), product_worst);
    $display("- figure: %0d trials within 20 Hz only with the shipped estimate, %0d only with the summed products",
             only_shipped, only_product);
    finish("handover_stats", passed * 100 >= count * 95, $sformatf(
           "%0d of %0d trials within 20 Hz, under 95 in 100", passed, count));
  endtask

  // Report the pass rate at other levels beside the target
  task handover_sweep(string name, real low, real high);
    int passed;
    real rms, worst;
    real levels[2];
    levels[0] = low;
    levels[1] = high;
    foreach (levels[index]) begin
      trials(levels[index], 100, passed, rms, worst);
      $display("- figure: %0.0f dB-Hz, %0d of 100 within 20 Hz, rms %0.1f Hz, worst %0.1f Hz",
               levels[index], passed, rms, worst);
    end
    finish(name, 1, "");
  endtask

  // Check every finished handover against 20 Hz
  function bit all_within(string label);
    bit passed = 1;
    foreach (bench.finished[index]) begin
      FfeRun run = bench.finished[index];
      $display("- %s channel %0d: outcome %s, error %0.1f Hz", label, run.channel,
               run.outcome.name(), run.frequency_error);
      if (run.outcome != mrl_ffe_pkg::OUTCOME_DONE || run.frequency_error > 20.0
          || run.frequency_error < -20.0) begin
        passed = 0;
        bench.describe_sums(run);
      end
    end
    return passed;
  endfunction

  task bit_edge();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    bench.finished.delete();
    for (int ch = 0; ch < 8; ch++) begin
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch + 3, ch, 1024, signal, entry);
      edge_before_sum(ch, ch % 4 + 1);
      $display("- channel %0d: bit edge between sums %0d and %0d", ch, ch % 4, ch % 4 + 1);
    end
    bench.wait_runs(800_000, timed_out);
    finish("bit_edge", all_within("bit edge"), "a handover missed 20 Hz");
  endtask

  task residual_200();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    real residuals[8] = '{195.0, -195.0, 200.0, -200.0, 190.0, -190.0, 200.0, -200.0};
    bench.finished.delete();
    foreach (residuals[ch]) begin
      signal = make_signal(DIRECTED_CN0, scene.range(-5000.0, 5000.0), residuals[ch],
                           scene.range(0.0, 16368.0), bench.next_sample - 30_000, entry);
      start(ch + 10, ch, 1024, signal, entry);
      if (ch >= 4) edge_before_sum(ch, ch - 3);
      $display("- channel %0d: residual %0.0f Hz%s", ch, residuals[ch], ch >= 4 ? ", bit edge" : "");
    end
    bench.wait_runs(800_000, timed_out);
    finish("residual_200", all_within("residual"), "a handover missed 20 Hz");
  endtask

  // Epochs at the code wrap, and one that falls exactly at the lead
  task code_wrap();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, exact;
    sample_index_t request_index, snap;
    real offsets[6] = '{0.2, 0.9, 0.5, 16367.2, 16367.6, 16367.95};
    bench.finished.delete();
    foreach (offsets[ch]) begin
      signal = make_signal(DIRECTED_CN0, scene.range(-5000.0, 5000.0), scene.range(-100.0, 100.0),
                           offsets[ch], bench.next_sample - 40_000, entry);
      start(ch, ch, 1024, signal, entry);
      $display("- channel %0d: epoch %0.2f samples after the snapshot start, code phase %0d",
               ch, offsets[ch], entry.code_phase);
    end

    // Place an epoch exactly at N(u) + H, on the grid and without code Doppler
    exact = 1;
    for (int index = 0; index < 3; index++) begin
      int ch = 6 + index;
      int grid = index * 4;
      int lead = index == 2 ? 64 : 1024;
      bench.wait_cycles(250);
      request_index = bench.index_at(3);
      snap = request_index + sample_index_t'(lead) - sample_index_t'(grid * 1023)
          - sample_index_t'(2 * 16368);
      signal = make_signal(DIRECTED_CN0, 3.0, 0.0, real'(grid * 1023), snap, entry);
      entry.peak_before = entry.peak_after;
      start(20 + index, ch, lead, signal, entry);
      if (bench.runs[ch] != null) begin
        $display("- channel %0d: lead %0d, start index %0d at N(u) + H, code phase %0d", ch, lead,
                 bench.runs[ch].expected_cmd.start_index - request_index,
                 bench.runs[ch].expected_cmd.code_phase);
        if (bench.runs[ch].request_index != request_index
            || bench.runs[ch].expected_cmd.start_index != request_index + sample_index_t'(lead)
            || bench.runs[ch].expected_cmd.code_phase != 0)
          exact = 0;
      end
    end
    bench.wait_runs(800_000, timed_out);
    finish("code_wrap", all_within("wrap") && exact,
           exact ? "a handover missed 20 Hz" : "the exact epoch was not placed at N(u) + H");
  endtask

  task refusals();
    mrl_acq_pkg::acq_result_t entry, good;
    mrl_ffe_pkg::ffe_cfg_t value;
    mrl_ffe_pkg::ffe_refusal_e refusal;
    FfeSignal signal;
    ch_cmd_t rates;
    bit accepted, timed_out;
    sample_index_t now;

    // Refuse bad entries
    signal = random_signal(DIRECTED_CN0, good);
    value = target(4, 1, 1024);
    entry = good;
    entry.valid = 0;
    refuse("entry not valid", value, entry, mrl_ffe_pkg::REFUSE_NOT_DETECTED);
    entry = good;
    entry.detected = 0;
    entry.xcorr = 1;
    refuse("entry not detected", value, entry, mrl_ffe_pkg::REFUSE_NOT_DETECTED);
    entry = good;
    entry.xcorr = 1;
    entry.refined = 0;
    refuse("entry demoted", value, entry, mrl_ffe_pkg::REFUSE_XCORR);
    entry = good;
    entry.refined = 0;
    refuse("entry unrefined", value, entry, mrl_ffe_pkg::REFUSE_UNREFINED);

    // Refuse snapshots 2^26 samples old or from the future
    bench.wait_cycles(10);
    entry = good;
    entry.snap_start_index = bench.index_at(3) - (64'd1 << 26);
    refuse("snapshot 2^26 samples old", value, entry, mrl_ffe_pkg::REFUSE_STALE);
    entry.snap_start_index = bench.index_at(3) + 1;
    refuse("snapshot after the request", value, entry, mrl_ffe_pkg::REFUSE_STALE);

    // Accept one sample younger, then refuse the busy channel and the busy start engine
    now = bench.index_at(3);
    signal = make_signal(DIRECTED_CN0, 1200.0, 20.0, 5000.0, now - (64'd1 << 26) + 1, entry);
    bench.request(value, entry, signal, 0, refusal, accepted);
    $display("- snapshot 2^26 - 1 samples old: %s, accepted %0b", refusal.name(), accepted);
    bench.check(accepted, "snapshot 2^26 - 1 samples old refused");
    value = target(5, 2, 1024);
    bench.cfg = value;
    bench.attempt = 1;
    @(posedge bench.vif.clk);
    bench.attempt = 0;
    $display("- second request in the next cycle: %s", bench.last_refusal.name());
    bench.check(bench.last_refusal == mrl_ffe_pkg::REFUSE_START_BUSY,
                "second request right after an accepted one not refused START_BUSY");
    bench.wait_cycles(300);
    entry = good;
    refuse("handover in progress", target(7, 1, 1024), entry, mrl_ffe_pkg::REFUSE_CHANNEL_BUSY);
    entry.valid = 0;
    refuse("handover in progress, entry not valid", target(7, 1, 1024), entry,
           mrl_ffe_pkg::REFUSE_CHANNEL_BUSY);
    bench.wait_runs(800_000, timed_out);
    bench.check_channel(1);

    // Refuse a channel in track
    entry = good;
    refuse("channel in track", target(7, 1, 1024), entry, mrl_ffe_pkg::REFUSE_CHANNEL_BUSY);

    // Refuse an occupied command slot, then the idle pulse
    rates = '0;
    rates.op = CMD_RATES;
    rates.channel = 4'd9;
    bench.wait_frame_cycle(1);
    bench.firmware(rates);
    bench.wait_cycles(1);
    bench.cfg = target(8, 9, 1024);
    bench.results[8] = good;
    bench.wait_cycles(1);
    bench.attempt = 1;
    @(posedge bench.vif.clk);
    bench.attempt = 0;
    $display("- command slot occupied: %s, busy %0b", bench.last_refusal.name(),
             bench.vif.cmd_busy[9]);
    bench.check(bench.last_refusal == mrl_ffe_pkg::REFUSE_CHANNEL_BUSY, "busy command slot not refused");
    bench.wait_cycles(10);
    bench.wait_frame_cycle(1);
    bench.idle_channel(10);
    bench.cfg = target(8, 10, 1024);
    bench.wait_cycles(4);
    bench.attempt = 1;
    @(posedge bench.vif.clk);
    bench.attempt = 0;
    $display("- idle pulse of the channel: %s", bench.last_refusal.name());
    bench.check(bench.last_refusal == mrl_ffe_pkg::REFUSE_CHANNEL_BUSY, "idle pulse not refused");
    bench.check(bench.attempts > 0, "no request attempted");
    bench.wait_cycles(300);
    finish("refusals", 1, "");
  endtask

  task weak_signal();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, passed;
    bench.cfg.power_threshold = 32'd273_000;
    bench.finished.delete();
    signal = random_signal(-200.0, entry);
    start(2, 2, 1024, signal, entry);
    signal = random_signal(DIRECTED_CN0, entry);
    start(3, 3, 1024, signal, entry);
    signal = random_signal(30.0, entry);
    start(4, 4, 1024, signal, entry);
    bench.wait_runs(800_000, timed_out);
    passed = 1;
    foreach (bench.finished[index]) begin
      FfeRun run = bench.finished[index];
      $display("- channel %0d: power %0d against %0d, outcome %s", run.channel, run.refined.power,
               5 * longint'(run.cfg.power_threshold) * 65536, run.outcome.name());
    end
    bench.wait_cycles(20);
    for (int ch = 2; ch <= 4; ch++) bench.check_channel(ch);
    passed = bench.runs[2] != null && bench.runs[2].outcome == mrl_ffe_pkg::OUTCOME_WEAK
        && bench.runs[3] != null && bench.runs[3].outcome == mrl_ffe_pkg::OUTCOME_DONE
        && bench.channels[2].mode == MODE_IDLE;

    // Set the threshold one unit either side of the measured power after the fifth sum
    for (int ch = 5; ch <= 6; ch++) begin
      FfeRun run;
      bench.cfg.power_threshold = 0;
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch, ch, 1024, signal, entry);
      run = bench.runs[ch];
      while (!run.judged && !run.ended) bench.wait_cycles(1);
      bench.cfg.power_threshold = 32'(run.refined.power / (5 * 65536)) + (ch == 6 ? 1 : 0);
      run.refined.below_threshold = run.refined.power < 5 * longint'(bench.cfg.power_threshold) * 65536;
      bench.wait_runs(800_000, timed_out);
      $display("- channel %0d: power %0d against %0d, outcome %s", ch, run.refined.power,
               5 * longint'(bench.cfg.power_threshold) * 65536, run.outcome.name());
      bench.check_channel(ch);
      if (run.outcome != (ch == 6 ? mrl_ffe_pkg::OUTCOME_WEAK : mrl_ffe_pkg::OUTCOME_DONE)) passed = 0;
    end
    finish("weak", passed, "noise-only handover did not fail or the strong one did not pass");
  endtask

  // Judge weak and normal handovers against the reset value of the power threshold
  task reset_threshold();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, passed;
    real levels[4] = '{-200.0, 25.0, 42.0, 42.0};
    mrl_ffe_pkg::ffe_outcome_e expected[4] = '{mrl_ffe_pkg::OUTCOME_WEAK, mrl_ffe_pkg::OUTCOME_WEAK,
                                               mrl_ffe_pkg::OUTCOME_DONE, mrl_ffe_pkg::OUTCOME_DONE};
    bench.cfg.power_threshold = mrl_ffe_pkg::POWER_THRESHOLD_RESET;
    bench.finished.delete();
    foreach (levels[k]) begin
      signal = random_signal(levels[k], entry);
      start(k + 7, k, 1024, signal, entry);
    end
    bench.wait_runs(800_000, timed_out);
    bench.wait_cycles(20);
    passed = !timed_out;
    foreach (levels[k]) begin
      FfeRun run = bench.runs[k];
      bench.check_channel(k);
      if (run == null) begin
        passed = 0;
        continue;
      end
      $display("- %s: mean power %0d against %0d, outcome %s", levels[k] < -100.0 ? "noise only"
               : $sformatf("%0.0f dB-Hz", levels[k]), run.refined.power / 5,
               longint'(bench.cfg.power_threshold) * 65536, run.outcome.name());
      if (run.outcome != expected[k]) passed = 0;
    end
    finish("reset_threshold", passed, "an outcome differs from the expected weak, weak, done, done");
  endtask

  // Track-mode start that firmware sends to restart a channel
  function ch_cmd_t firmware_start(int ch);
    ch_cmd_t cmd = '0;
    cmd.op = CMD_START;
    cmd.channel = 4'(ch);
    cmd.mode = MODE_TRACK;
    cmd.g2_seed = g2_seed(5'(ch));
    cmd.start_index = bench.next_sample + 40;
    cmd.code_step = CODE_STEP_NOMINAL;
    return cmd;
  endfunction

  // Restart channels by firmware around their weak verdicts
  task restart_weak();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, passed;
    longint verdict, planned[NUM_CHANNELS], begin_cycle;
    bit restarted[NUM_CHANNELS];
    int hits, kept;
    bench.cfg.power_threshold = '1;

    // Measure the verdict delay on one channel
    bench.finished.delete();
    signal = random_signal(DIRECTED_CN0, entry);
    start(0, 0, 1024, signal, entry);
    bench.wait_runs(800_000, timed_out);
    verdict = bench.runs[0].failed_due - 1 - bench.runs[0].fifth_cycle;
    $display("- weak verdict %0d cycles after the fifth sum", verdict);
    foreach (bench.runs[ch]) bench.runs[ch] = null;

    // Start a handover on every channel
    bench.finished.delete();
    bench.wait_cycles(40);
    foreach (planned[ch]) begin
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch + 4, ch, 1024, signal, entry);
      planned[ch] = -1;
      restarted[ch] = 0;
    end

    // Let the firmware idle land on a frame start from one frame before to two after the verdict
    // and send the new start in that frame start cycle, when the slot empties. Each lane group
    // gets one channel aimed at the verdict cycle itself, because the groups see their dumps in
    // different cycles of the frame.
    begin_cycle = bench.cycle;
    while (bench.cycle - begin_cycle < 800_000) begin
      bit open = 0;
      foreach (planned[ch]) begin
        FfeRun run = bench.runs[ch];
        if (restarted[ch] || run == null) continue;
        open = 1;
        if (planned[ch] < 0 && run.judged) begin
          planned[ch] = run.fifth_cycle + verdict + 5 * (ch % 4 - 1);
          while (planned[ch] % 5 != bench.strobe_phase) planned[ch]++;
        end
        if (planned[ch] >= 0 && bench.cycle == planned[ch] - 1) begin
          if (bench.firmware_queue.size() != 0) begin
            planned[ch] += 5;
            continue;
          end
          bench.idle_channel(ch);
          bench.firmware(firmware_start(ch));
          restarted[ch] = 1;
        end
      end
      if (!open) break;
      bench.wait_cycles(1);
    end
    bench.wait_runs(800_000, timed_out);
    bench.wait_cycles(400);

    // Every new run must be running in track, whatever the handover's outcome
    hits = 0;
    kept = 0;
    foreach (planned[ch]) begin
      FfeRun run = bench.runs[ch];
      bit hit = run.outcome == mrl_ffe_pkg::OUTCOME_WEAK && run.failed_due - 1 == planned[ch];
      bit running = bench.channels[ch].mode == MODE_TRACK && bench.channels[ch].running;
      bench.check_channel(ch);
      if (hit) hits++;
      if (running) kept++;
      $display("- channel %0d: idle applied %0d cycles after the verdict, outcome %s, new run %s", ch,
               planned[ch] - (run.outcome == mrl_ffe_pkg::OUTCOME_WEAK ? run.failed_due - 1
                              : run.fifth_cycle + verdict), run.outcome.name(),
               running ? "running" : "lost");
    end
    $display("- %0d verdicts in the frame start of the idle, %0d of 16 new runs running, %0d stale commands dropped",
             hits, kept, bench.stale_commands);
    passed = !timed_out && kept == NUM_CHANNELS && hits > 0;
    finish("restart_weak", passed, $sformatf("%0d of 16 new runs running, %0d verdicts in the idle's frame start",
                                             kept, hits));
  endtask

  // Idle each channel a set number of cycles after its fifth sum, or after its second
  task idle_after_fifth(int delays[NUM_CHANNELS], bit idled[NUM_CHANNELS]);
    longint start_cycle = bench.cycle;
    while (bench.cycle - start_cycle < 800_000) begin
      bit open = 0;
      foreach (delays[ch]) begin
        FfeRun run = bench.runs[ch];
        if (idled[ch] || run == null) continue;
        open = 1;
        if ((delays[ch] == -2 && run.sums.size() == 2)
            || (delays[ch] >= 0 && run.judged && bench.cycle >= run.fifth_cycle + delays[ch])) begin
          bench.idle_channel(ch);
          idled[ch] = 1;
        end
      end
      if (!open) break;
      bench.wait_cycles(1);
    end
  endtask

  // Idle channels at points of their handover, then hand over again
  task idle_cancel();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, idled[NUM_CHANNELS];
    int delays[NUM_CHANNELS] = '{-1, -2, 0, 1, 2, 3, 4, 6, 8, 10, 12, 16, 24, 40, 80, 200};
    int cancelled, completed;
    longint commit;
    bench.finished.delete();
    foreach (delays[ch]) begin
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch, ch, 1024, signal, entry);
      idled[ch] = 0;
      if (delays[ch] == -1) begin
        bench.idle_channel(ch);
        idled[ch] = 1;
      end
    end

    idle_after_fifth(delays, idled);
    bench.wait_runs(800_000, timed_out);
    cancelled = 0;
    completed = 0;
    foreach (delays[ch]) begin
      FfeRun run = bench.runs[ch];
      bench.check_channel(ch);
      if (run.outcome == mrl_ffe_pkg::OUTCOME_CANCELLED) cancelled++;
      if (run.outcome == mrl_ffe_pkg::OUTCOME_DONE) completed++;
      $display("- channel %0d idled %0d cycles after %s: %s", ch, delays[ch] < 0 ? 0 : delays[ch],
               delays[ch] == -1 ? "the request" : delays[ch] == -2 ? "the second sum" : "the fifth sum",
               run.outcome.name());
    end
    bench.check(bench.runs[0].outcome == mrl_ffe_pkg::OUTCOME_CANCELLED
                && bench.runs[1].outcome == mrl_ffe_pkg::OUTCOME_CANCELLED,
                "handover idled before its fifth sum not cancelled");
    bench.check(cancelled + completed == NUM_CHANNELS, "an idled handover ended neither cancelled nor done");
    commit = bench.runs[15].outcome == mrl_ffe_pkg::OUTCOME_DONE ?
        bench.runs[15].update_cycle - bench.runs[15].fifth_cycle : 200;
    foreach (bench.runs[ch]) bench.runs[ch] = null;

    // Idle around the commit cycle measured on the last channel
    $display("- update %0d cycles after the fifth sum, idling around it", commit);
    bench.finished.delete();
    bench.wait_cycles(40);
    foreach (delays[ch]) begin
      delays[ch] = int'(commit) - 12 + ch;
      if (delays[ch] < 0) delays[ch] = 0;
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch + 8, ch, 1024, signal, entry);
      idled[ch] = 0;
    end
    idle_after_fifth(delays, idled);
    bench.wait_runs(800_000, timed_out);
    cancelled = 0;
    completed = 0;
    foreach (delays[ch]) begin
      FfeRun run = bench.runs[ch];
      bench.check_channel(ch);
      if (run.outcome == mrl_ffe_pkg::OUTCOME_CANCELLED) cancelled++;
      if (run.outcome == mrl_ffe_pkg::OUTCOME_DONE) completed++;
    end
    $display("- idled %0d to %0d cycles after the fifth sum: %0d cancelled, %0d done", delays[0],
             delays[15], cancelled, completed);
    bench.check(cancelled + completed == NUM_CHANNELS, "an idled handover ended neither cancelled nor done");
    foreach (bench.runs[ch]) bench.runs[ch] = null;

    // Hand over to the same channels again
    bench.finished.delete();
    bench.wait_cycles(40);
    foreach (delays[ch]) begin
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch + 16, ch, 1024, signal, entry);
    end
    bench.wait_runs(800_000, timed_out);
    finish("idle_cancel", all_within("next run"), "a handover after the idle missed 20 Hz");
  endtask

  // Sixteen handovers that start on one epoch and judge their fifth sums together
  task many();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    sample_index_t snap;
    longint first_fifth, last_fifth;
    snap = bench.next_sample - 5000;
    bench.finished.delete();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      signal = make_signal(DIRECTED_CN0, scene.range(-5000.0, 5000.0), scene.range(-100.0, 100.0), 8000.0,
                           snap, entry);
      start(ch + 8, ch, 1024, signal, entry);
    end

    // Check the status of every channel while the sums come in
    while (bench.runs[NUM_CHANNELS - 1] != null && !bench.runs[NUM_CHANNELS - 1].cmd_sent)
      bench.wait_cycles(1);
    bench.wait_cycles(20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) bench.check_channel(ch);
    bench.wait_runs(800_000, timed_out);
    first_fifth = 64'h7FFF_FFFF_FFFF_FFFF;
    last_fifth = 0;
    foreach (bench.finished[index]) begin
      FfeRun run = bench.finished[index];
      if (run.fifth_cycle < first_fifth) first_fifth = run.fifth_cycle;
      if (run.update_cycle - run.fifth_cycle > last_fifth) last_fifth = run.update_cycle - run.fifth_cycle;
      bench.check(run.expected_cmd.start_index == bench.finished[0].expected_cmd.start_index,
                  "the sixteen handovers do not start on one sample");
    end
    $display("- %0d handovers, longest wait from fifth sum to update %0d cycles", bench.finished.size(),
             last_fifth);
    finish("many", all_within("many") && bench.finished.size() == NUM_CHANNELS,
           "a handover missed 20 Hz or did not finish");
  endtask

  // Carrier steps at the stated limit and at the edges of the code aiding, tags about to wrap
  task doppler_limit();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    int steps[6] = '{100_924_327, -100_924_327, 1540, 1539, -1, 0};
    bench.finished.delete();
    foreach (steps[ch]) begin
      real residual = scene.range(-100.0, 100.0);
      signal = make_signal(DIRECTED_CN0, 0.0, 0.0, scene.range(0.0, 16368.0), bench.next_sample - 50_000,
                           entry);
      signal.carrier = real'(steps[ch]) + residual * 4294967296.0 / 16.368e6;
      signal.code_rate = 268435456.0 + signal.carrier / 1540.0;
      entry.frequency = steps[ch];
      bench.channels[ch].tag = ch % 2 == 0 ? 12'hFFF : 12'hFFE;
      bench.channels_dirty = 1;
      start(ch + 1, ch, 1024, signal, entry);
      $display("- channel %0d: carrier step %0d, residual %0.1f Hz, run tag %0d", ch, steps[ch],
               residual, bench.channels[ch].tag + 1'b1);
    end
    bench.wait_runs(800_000, timed_out);
    finish("doppler_limit", all_within("limit") && bench.finished.size() == 6,
           "a handover missed 20 Hz or did not finish");
  endtask

  // Pop and drop acquire dumps of channels that firmware started itself
  task foreign_dumps();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    ch_cmd_t cmd;
    bench.finished.delete();
    for (int ch = 0; ch < 8; ch++) begin
      cmd = '0;
      cmd.op = CMD_START;
      cmd.channel = 4'(ch);
      cmd.mode = MODE_ACQUIRE;
      cmd.g2_seed = g2_seed(5'(ch));
      cmd.start_index = bench.next_sample + 200 + 37 * ch;
      cmd.code_phase = 32'(scene.next());
      cmd.code_step = CODE_STEP_NOMINAL + 32'(ch);
      cmd.carrier_step = 32'(1000 * ch);
      bench.firmware(cmd);
    end
    bench.wait_cycles(40);
    for (int ch = 8; ch < NUM_CHANNELS; ch++) begin
      signal = random_signal(DIRECTED_CN0, entry);
      start(ch, ch, 1024, signal, entry);
    end
    bench.wait_runs(800_000, timed_out);
    $display("- %0d handovers beside 8 channels started in acquire by firmware",
             bench.finished.size());
    finish("foreign_dumps", all_within("beside firmware") && bench.finished.size() == 8,
           "a handover missed 20 Hz or did not finish");
  endtask

  // Reset in mid-handover and request in the first cycle after it
  task reset_test();
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out, zero;
    signal = random_signal(DIRECTED_CN0, entry);
    start(6, 3, 1024, signal, entry);
    signal = random_signal(DIRECTED_CN0, entry);
    start(7, 4, 1024, signal, entry);
    while (bench.runs[3].sums.size() < 2) bench.wait_cycles(1);
    $display("- reset with channel 3 at sum %0d", bench.runs[3].sums.size());
    bench.reset_active = 1;
    bench.wait_cycles(17);

    // Request on channel 3 as reset ends, snapshot at index 0 of the new count
    bench.finished.delete();
    signal = make_signal(DIRECTED_CN0, 2500.0, -60.0, 3000.0, bench.index_base, entry);
    bench.cfg = target(11, 3, 1024);
    bench.results[11] = entry;
    bench.pending_signal = signal;
    bench.wait_cycles(2);
    bench.reset_active = 0;
    bench.attempt = 1;
    @(posedge bench.vif.clk);
    bench.attempt = 0;
    zero = 1;
    foreach (bench.vif.ffe_ch_status[ch])
      if (ch != 3 && bench.vif.ffe_ch_status[ch] != '0) zero = 0;
    bench.check(zero, "channel status not cleared by reset");
    $display("- request in the first cycle after reset: %s", bench.last_refusal.name());
    bench.check(bench.last_accepted, "request in the first cycle after reset refused");
    bench.wait_runs(800_000, timed_out);
    bench.check_channel(3);
    finish("reset", all_within("after reset") && bench.finished.size() == 1,
           "handover after reset did not finish within 20 Hz");
  endtask

  // Start sample at N(u) with no lead, which the start command cannot meet
  task late_start(string name);
    mrl_acq_pkg::acq_result_t entry;
    FfeSignal signal;
    bit timed_out;
    sample_index_t request_index;
    bench.finished.delete();
    request_index = bench.index_at(3);
    signal = make_signal(DIRECTED_CN0, 3.0, 0.0, 0.0, request_index - 2 * 16368, entry);
    entry.peak_before = entry.peak_after;
    start(5, 5, 0, signal, entry);
    bench.wait_runs(800_000, timed_out);
    bench.wait_cycles(10);
    bench.check_channel(5);
    $display("- start index N(u) + %0d, outcome %s", bench.runs[5].expected_cmd.start_index
             - request_index, bench.runs[5].outcome.name());
    finish(name, bench.runs[5].outcome == mrl_ffe_pkg::OUTCOME_LATE && bench.failed_seen_late,
           "no late start with its o_failed pulse");
  endtask
endclass
