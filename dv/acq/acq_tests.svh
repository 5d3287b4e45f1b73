// Acquisition tests

  localparam int USE_CASE_RATIO = 56;
  localparam real USE_CASE_CN0 = 42.0;

  // Two satellites, a short grid and phase 2
  task automatic test_exact_basic(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    begin_test("exact_basic");
    scene = new(64'(seed) * 64'd1000 + 64'd1);
    void'(scene.add(3, 48.0, 1200.0, 311.4));
    void'(scene.add(17, 45.0, -2300.0, 802.9));
    c = base_cfg();
    c.prn_mask = (32'd1 << 2) | (32'd1 << 16) | (32'd1 << 8);
    c.bin_half_count = 6'd3;
    c.noncoherent_minus_one = 6'd1;
    c.refine_enable = 1'b1;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    foreach (scene.sats[k]) if (!log.hit(scene, seen[scene.sats[k].prn-1], k, 500.0)) log.error("strong satellite missed");
    end_test();
  endtask

  // Random settings, cycling through the coherent times
  task automatic test_exact_random(int seed, int runs);
    mrl_rng rng;
    begin_test("exact_random");
    rng = new(64'(seed) * 64'd7919 + 64'd3);
    for (int run = 0; run < runs; run++) begin
      acq_cfg_t c;
      acq_model model;
      acq_result_t seen[PRN_COUNT];
      longint cycles;
      int prn, other, subbins, cells, blocks, coherent;
      real center_hz, step_hz;
      scene = new(rng.next64());
      c = base_cfg();
      c.coherent = coherent_e'(run % 4);
      c.doppler_step = doppler_step_e'(rng.below(4));
      coherent = int'(coherent_ms(c.coherent));
      step_hz = (c.doppler_step == DOPPLER_STEP_250) ? 250.0 : (c.doppler_step == DOPPLER_STEP_500) ? 500.0 : 1000.0;
      subbins = int'($ceil(step_hz * 2.0 * real'(coherent) / 1000.0 - 1e-9));
      if (subbins < 1) subbins = 1;

      // Limit each PRN to about 60 blocks
      c.bin_half_count = 6'(rng.below(3));
      if ((2 * int'(c.bin_half_count) + 1) * subbins > 30) c.bin_half_count = 0;
      cells = (2 * int'(c.bin_half_count) + 1) * subbins;
      blocks = 1 + int'(rng.below(10 / coherent));
      while (cells * blocks > 60 && blocks > 1) blocks = blocks / 2;
      c.noncoherent_minus_one = 6'(blocks - 1);
      center_hz = real'(rng.range(-4000, 4000));
      c.doppler_center = hz_to_nco(center_hz);
      c.detect_ratio = 8'(rng.range(40, 96));
      c.refine_enable = rng.below(2);
      c.xcorr_enable = rng.below(2);
      c.guard_steps = 4'(rng.range(0, 6));
      c.xcorr_margin = 8'(rng.range(16, 128));

      // One satellite inside the grid and one PRN of noise
      prn = rng.range(1, 32);
      other = 1 + (prn + rng.range(0, 30)) % 32;
      void'(scene.add(prn, real'(rng.range(44, 52)),
                      center_hz + step_hz * (rng.uniform() - 0.5) * (2.0 * real'(c.bin_half_count) + 1.0),
                      1023.0 * rng.uniform()));
      c.prn_mask = (32'd1 << (prn - 1)) | (32'd1 << (other - 1));
      $display("acq: exact_random: run %0d of %0d, %0d cells of %0d blocks a PRN", run + 1, runs, cells, blocks);
      exact_search(c, model, seen, cycles);
      report_sats(seen);
    end

    // Widest grid, with the span field above its limit
    begin
      acq_cfg_t c;
      acq_model model;
      acq_result_t seen[PRN_COUNT];
      longint cycles;
      scene = new(rng.next64());
      void'(scene.add(29, 47.0, -8300.0, 77.7));
      c = base_cfg();
      c.doppler_step = DOPPLER_STEP_250;
      c.bin_half_count = 6'd63;
      c.prn_mask = 32'd1 << 28;
      $display("acq: exact_random: widest grid, span field 63");
      exact_search(c, model, seen, cycles);
      report_sats(seen);
    end
    end_test();
  endtask

  // Cold search of use case 2 and its time after the snapshot
  task automatic test_cold_timing(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int found;
    begin_test("cold_timing");
    scene = new(64'(seed) * 64'd1000 + 64'd2);
    void'(scene.add(5, 47.0, 3100.0, 120.2));
    void'(scene.add(12, 46.0, -1750.0, 640.7));
    void'(scene.add(24, 45.0, 250.0, 901.3));
    c = base_cfg();
    c.prn_mask = '1;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    found = 0;
    foreach (scene.sats[k]) if (log.hit(scene, seen[scene.sats[k].prn-1], k, 500.0)) found++;
    $display("acq: cold_timing: 32 PRNs x 21 bins, T = 1 ms, N = 1: %0d cycles (%.2f ms) after the snapshot, target %0d cycles, %0d PRNs detected",
             cycles, real'(cycles) / 81840.0, COLD_TARGET_CYCLES, model.detected_count);
    if (cycles > COLD_TARGET_CYCLES) log.error("cold search slower than 40 ms after the snapshot");
    if (found != scene.sats.size()) log.error("a satellite of the cold search was missed");
    end_test();
  endtask

  // Cold search with twelve satellites detected and the check on
  task automatic test_cold_timing_check(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    longint model_cycles;
    int found;
    int doppler[12] = '{3100, -1750, 250, -4300, 6200, -7800, 1400, 8900, -2600, 5100, -9400, -300};
    int prns[12] = '{5, 12, 24, 2, 7, 9, 15, 18, 21, 27, 30, 31};
    begin_test("cold_timing_check");
    scene = new(64'(seed) * 64'd1000 + 64'd5);
    void'(scene.add(prns[0], 60.0, real'(doppler[0]), 120.2));
    for (int k = 1; k < 12; k++) void'(scene.add(prns[k], 44.0 + real'(k % 6), real'(doppler[k]), 85.3 * real'(k) + 7.7));
    c = base_cfg();
    c.prn_mask = '1;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;
    c.xcorr_enable = 1'b1;
    c.guard_steps = 4'd4;
    c.xcorr_margin = 8'd128;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    found = 0;
    foreach (scene.sats[k]) if (log.hit(scene, seen[scene.sats[k].prn-1], k, 500.0)) found++;

    // Count 2,048 cycles per forward transform, a lower bound on the time of the model's search
    model_cycles = longint'(model.forward_slots) * 64'd2048;
    $display("acq: cold_timing_check: %0d of 12 satellites found, %0d PRNs detected in the model, %0d cycles (%.2f ms) after the snapshot, the model's %0d forward transforms take %.2f ms, target %0d cycles",
             found, model.detected_count, cycles, real'(cycles) / 81840.0, model.forward_slots,
             real'(model_cycles) / 81840.0, COLD_TARGET_CYCLES);
    if (cycles > COLD_TARGET_CYCLES) log.error("cold search with the check slower than 40 ms after the snapshot");
    if (model_cycles > COLD_TARGET_CYCLES) log.error("transforms of the model's search exceed 40 ms");
    end_test();
  endtask

  // Search time of 1 ms x 10 over 32 PRNs
  task automatic test_search_time_10(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    begin_test("search_time_10");
    scene = new(64'(seed) * 64'd1000 + 64'd4);
    void'(scene.add(7, 42.0, -600.0, 333.3));
    c = base_cfg();
    c.prn_mask = '1;
    c.noncoherent_minus_one = 6'd9;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    $display("acq: search_time_10: 32 PRNs x 21 bins, T = 1 ms, N = 10: %0d cycles (%.1f ms) after the snapshot",
             cycles, real'(cycles) / 81840.0);
    end_test();
  endtask

  // Detection of one satellite at 42 dB-Hz with 1 ms x 10
  task automatic test_detect(string name, int seed, int trials);
    mrl_rng rng;
    int hits;
    int required;
    longint cycles_sum;
    begin_test(name);
    rng = new(64'(seed) * 64'd104729 + 64'd5);
    hits = 0;
    cycles_sum = 0;
    for (int trial = 0; trial < trials; trial++) begin
      acq_cfg_t c;
      acq_model model;
      acq_result_t seen[PRN_COUNT];
      longint cycles;
      int prn;
      bit found;
      scene = new(rng.next64());
      prn = rng.range(1, 32);
      void'(scene.add(prn, USE_CASE_CN0, real'(rng.range(-9000, 9000)), 1023.0 * rng.uniform()));
      c = base_cfg();
      c.prn_mask = 32'd1 << (prn - 1);
      c.noncoherent_minus_one = 6'd9;
      c.detect_ratio = 8'(USE_CASE_RATIO);
      c.refine_enable = 1'b1;
      exact_search(c, model, seen, cycles);
      cycles_sum += cycles;
      found = log.hit(scene, seen[prn-1], 0, 500.0);
      if (found) hits++;
      $display("acq: %s: trial %0d of %0d, PRN %0d at %.0f Hz, code phase %.1f: %s (n=%0d, %.0f Hz, peak %0d, second %0d)",
               test_name, trial + 1, trials, prn, scene.sats[0].doppler_hz, scene.expected_code_phase(0),
               found ? "detected" : "missed", seen[prn-1].code_phase, nco_to_hz(seen[prn-1].frequency),
               seen[prn-1].peak, seen[prn-1].second_peak);
    end
    required = (9 * trials + 9) / 10;
    $display("acq: %s: %0d of %0d detected at %.0f dB-Hz (%.1f%%), at least %0d required",
             test_name, hits, trials, USE_CASE_CN0, 100.0 * real'(hits) / real'(trials), required);
    $display("acq: %s: 1 ms x 10 over 21 bins took %0d cycles a PRN after the snapshot, phase 2 included",
             test_name, cycles_sum / trials);
    if (hits < required) log.error("detection rate below 90%");
    end_test();
  endtask

  // False alarms on noise-only snapshots
  task automatic test_false_alarm(string name, int seed, int snapshots, int prns_per_snapshot);
    mrl_rng rng;
    int alarms;
    int trials;
    begin_test(name);
    rng = new(64'(seed) * 64'd15485863 + 64'd6);
    alarms = 0;
    trials = 0;
    for (int snapshot = 0; snapshot < snapshots; snapshot++) begin
      acq_cfg_t c;
      acq_model model;
      acq_result_t seen[PRN_COUNT];
      longint cycles;
      scene = new(rng.next64());
      c = base_cfg();
      c.prn_mask = '0;
      while ($countones(c.prn_mask) < prns_per_snapshot) c.prn_mask[rng.below(32)] = 1'b1;
      c.noncoherent_minus_one = 6'd9;
      c.detect_ratio = 8'(USE_CASE_RATIO);
      exact_search(c, model, seen, cycles);
      for (int prn = 0; prn < PRN_COUNT; prn++) begin
        if (!c.prn_mask[prn]) continue;
        trials++;
        if (seen[prn].detected) begin
          alarms++;
          $display("acq: %s: PRN %0d reported at n=%0d, peak %0d, second %0d", test_name, prn + 1,
                   seen[prn].code_phase, seen[prn].peak, seen[prn].second_peak);
        end
      end
      $display("acq: %s: snapshot %0d of %0d, %0d alarms in %0d PRN searches", test_name, snapshot + 1,
               snapshots, alarms, trials);
    end
    $display("acq: %s: %0d false alarms in %0d PRN searches (%.2f%%), limit 1%%", test_name, alarms, trials,
             100.0 * real'(alarms) / real'(trials));
    if (100 * alarms > trials) log.error("false alarm rate above 1%");
    end_test();
  endtask

  // Satellite with a sign change of its data inside the snapshot
  task automatic test_bit_edge(int seed, bit ten_ms);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    acq_sat sat;
    real edge_ms;
    begin_test(ten_ms ? "bit_edge_10ms" : "bit_edge_1ms");
    scene = new(64'(seed) * 64'd1000 + (ten_ms ? 64'd8 : 64'd7));
    c = base_cfg();
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;

    // Put the edge a fixed time after the first snapshot sample
    edge_ms = ten_ms ? 3.0 : 4.5;
    if (ten_ms) begin
      c.coherent = COHERENT_10MS;
      c.doppler_step = DOPPLER_STEP_250;
      c.bin_half_count = 6'd1;
      sat = scene.add(11, 48.0, 140.0, 20460.0 - 1023.0 * edge_ms - 0.3);
    end else begin
      c.noncoherent_minus_one = 6'd9;
      c.bin_half_count = 6'd2;
      sat = scene.add(11, 44.0, 700.0, 20460.0 - 1023.0 * edge_ms - 0.3);
    end
    sat.bits = new[2];
    sat.bits[0] = 1;
    sat.bits[1] = -1;
    c.prn_mask = 32'd1 << 10;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    if (!log.hit(scene, seen[10], 0, ten_ms ? 125.0 : 500.0)) log.error("satellite with a bit edge missed");
    end_test();
  endtask

  // Doppler halfway between two 1 kHz bins
  task automatic test_between_bins(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    real offset;
    begin_test("between_bins");
    scene = new(64'(seed) * 64'd1000 + 64'd9);
    void'(scene.add(21, 44.0, 1500.0, 514.2));
    c = base_cfg();
    c.prn_mask = 32'd1 << 20;
    c.bin_half_count = 6'd3;
    c.noncoherent_minus_one = 6'd9;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    offset = nco_to_hz(seen[20].frequency) - 1500.0;
    $display("acq: between_bins: refined frequency %.1f Hz from the truth", offset);
    if (!log.hit(scene, seen[20], 0, 100.0) || !seen[20].refined) log.error("satellite between bins not refined to 100 Hz");
    end_test();
  endtask

  // Strong satellite against PRNs of noise, with and without a real weak one
  task automatic test_strong_xcorr(int seed, bit with_weak, bit short_coherent);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int reported;
    real strong_cn0;
    begin_test({with_weak ? "strong_with_weak" : "strong_xcorr", short_coherent ? "_1ms" : ""});
    scene = new(64'(seed) * 64'd1000 + (with_weak ? 64'd11 : 64'd10) + (short_coherent ? 64'd20 : 64'd0));

    // Put the weak one at the detection level of the 1 ms x 10 search
    strong_cn0 = short_coherent ? USE_CASE_CN0 + 20.0 : 60.0;
    void'(scene.add(2, strong_cn0, 120.0, 600.25));
    if (with_weak) void'(scene.add(13, strong_cn0 - 20.0, -310.0, 95.6));

    // Reach 1 kHz from the strong satellite, where its leaks are strongest
    c = base_cfg();
    if (short_coherent) begin
      c.noncoherent_minus_one = 6'd9;
      c.bin_half_count = 6'd4;
      c.detect_ratio = 8'(USE_CASE_RATIO);
    end else begin
      c.coherent = COHERENT_10MS;
      c.doppler_step = DOPPLER_STEP_250;
      c.bin_half_count = 6'd4;
      c.detect_ratio = 8'd48;
    end
    c.refine_enable = 1'b1;
    c.xcorr_enable = 1'b1;
    c.guard_steps = 4'd4;
    c.xcorr_margin = 8'd128;
    c.prn_mask = '1;
    acq_model::trace_checks = 1'b1;
    exact_search(c, model, seen, cycles);
    acq_model::trace_checks = 1'b0;
    report_sats(seen);
    reported = 0;
    for (int prn = 0; prn < PRN_COUNT; prn++) begin
      if (!c.prn_mask[prn]) continue;
      if (seen[prn].xcorr) $display("acq: %s: PRN %0d holds a cross-correlation, detected %0b", test_name, prn + 1,
                                    seen[prn].detected);
      if (prn != 1 && prn != 12 && seen[prn].detected) begin
        reported++;
        $display("acq: %s: PRN %0d without signal reported at n=%0d, peak %0d", test_name, prn + 1,
                 seen[prn].code_phase, seen[prn].peak);
      end
    end
    if (!log.hit(scene, seen[1], 0, 125.0)) log.error("strong satellite missed");
    if (with_weak && !log.hit(scene, seen[12], 1, 125.0)) log.error("weak satellite missed or demoted");
    if (reported > 0) log.error("cross-correlation reported as a weak PRN");
    end_test();
  endtask

  // Satellites 100 Hz and 125 Hz from the 250 Hz bins at T = 10 ms
  task automatic test_blind_zone(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    begin_test("blind_zone");
    scene = new(64'(seed) * 64'd1000 + 64'd12);
    void'(scene.add(8, 40.0, 100.0, 401.9));
    void'(scene.add(26, 40.0, -375.0, 870.4));
    c = base_cfg();
    c.coherent = COHERENT_10MS;
    c.doppler_step = DOPPLER_STEP_250;
    c.bin_half_count = 6'd2;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = 1'b1;
    c.prn_mask = (32'd1 << 7) | (32'd1 << 25);
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    foreach (scene.sats[k]) if (!log.hit(scene, seen[scene.sats[k].prn-1], k, 50.0)) log.error("satellite between bins missed");
    end_test();
  endtask

  // Start a search without waiting for its end
  task automatic launch(acq_cfg_t settings);
    @(negedge clk);
    cfg = settings;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  function automatic acq_cfg_t abort_cfg();
    acq_cfg_t c;
    c = base_cfg();
    c.prn_mask = 32'h0000_0FF0;
    c.bin_half_count = 6'd2;
    c.noncoherent_minus_one = 6'd1;
    c.detect_ratio = 8'd48;
    c.refine_enable = 1'b1;
    return c;
  endfunction


  // Abort in phase 1, in phase 2 and before the capture, then search again
  task automatic test_abort(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles, abort_cycle;
    bit finished;
    int valid_count, refined_count, first_done;
    begin_test("abort");
    scene = new(64'(seed) * 64'd1000 + 64'd13);
    void'(scene.add(6, 50.0, 800.0, 100.1));
    void'(scene.add(9, 50.0, -900.0, 700.7));
    void'(scene.add(10, 50.0, 1900.0, 222.2));
    c = abort_cfg();

    // Abort while the seventh PRN of the mask is searched
    first_done = done_count;
    launch(c);
    while (!(status.phase == ACQ_PHASE_SEARCH && status.prn >= 5'd10) && busy) @(negedge clk);
    repeat (3000) @(negedge clk);
    abort = 1'b1;
    abort_cycle = cycle;
    @(negedge clk);
    abort = 1'b0;
    wait_done(first_done, finished);
    model = new();
    model.run(scene.snapshot, c);
    read_results(seen);
    log.check_aborted(model, seen, valid_count, refined_count);
    $display("acq: abort: in phase 1 at PRN index %0d, done %0d cycles later, %0d valid, %0d refined entries",
             status.prn, finish_cycle - abort_cycle, valid_count, refined_count);
    if (!status.aborted) log.error("aborted flag not set");
    if (valid_count < 6 || valid_count > 7 || refined_count != 0) log.error("unexpected entries after the abort in phase 1");
    if (finish_cycle - abort_cycle > 4 * 2560 + 4096) log.error("abort took too long");

    // Abort in phase 2
    first_done = done_count;
    launch(c);
    while (status.phase != ACQ_PHASE_REFINE && busy) @(negedge clk);
    repeat (25000) @(negedge clk);
    abort = 1'b1;
    abort_cycle = cycle;
    @(negedge clk);
    abort = 1'b0;
    wait_done(first_done, finished);
    model = new();
    model.run(scene.snapshot, c);
    read_results(seen);
    log.check_aborted(model, seen, valid_count, refined_count);
    $display("acq: abort: in phase 2, done %0d cycles later, %0d valid, %0d refined entries",
             finish_cycle - abort_cycle, valid_count, refined_count);
    if (!status.aborted) log.error("aborted flag not set in phase 2");
    if (valid_count != 8 || refined_count < 1 || refined_count > 2)
      log.error("unexpected entries after the abort in phase 2");

    // Abort while the front end refuses the capture
    refuse_requests = 1000;
    first_done = done_count;
    launch(c);
    repeat (200) @(negedge clk);
    abort = 1'b1;
    abort_cycle = cycle;
    @(negedge clk);
    abort = 1'b0;
    wait_done(first_done, finished);
    refuse_requests = 0;
    read_results(seen);
    $display("acq: abort: before the capture, done %0d cycles later, capture_error %0b", finish_cycle - abort_cycle,
             status.capture_error);
    foreach (seen[prn]) if (seen[prn] !== '0) log.error($sformatf("entry of PRN %0d after an abort before the capture", prn + 1));
    if (!status.aborted || !status.capture_error) log.error("flags after an abort before the capture");
    if (finish_cycle - abort_cycle > 16) log.error("abort before the capture not immediate");

    // A full search afterwards
    exact_search(c, model, seen, cycles);
    if (status.aborted) log.error("aborted flag kept by a new search");
    end_test();
  endtask

  // A second start while busy is ignored
  task automatic test_start_busy(int seed);
    acq_cfg_t c, other;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint start_cycle;
    bit finished;
    int first_done, mismatches;
    begin_test("start_busy");
    scene = new(64'(seed) * 64'd1000 + 64'd14);
    void'(scene.add(6, 50.0, 800.0, 100.1));
    c = abort_cfg();
    c.prn_mask = 32'h0000_0060;
    other = base_cfg();
    other.prn_mask = 32'hFFFF_0000;
    first_done = done_count;
    launch(c);
    repeat (100) @(negedge clk);
    launch(other);
    while (snap_busy || !snap_read_granted) @(negedge clk);
    repeat (50000) @(negedge clk);
    launch(other);
    wait_done(first_done, finished);
    repeat (20) @(negedge clk);
    if (done_count != first_done + 1) log.error("more than one o_done for one search");
    if (busy) log.error("a start while busy began a second search");
    model = new();
    model.run(scene.snapshot, c);
    read_results(seen);
    mismatches = log.compare(model.results, seen);
    $display("acq: start_busy: %0d entries differ from the first search", mismatches);
    end_test();
  endtask

  // Reset in mid-search, then a clean search
  task automatic test_reset_mid(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int first_done;
    begin_test("reset_mid");
    scene = new(64'(seed) * 64'd1000 + 64'd15);
    void'(scene.add(9, 50.0, -900.0, 700.7));
    c = abort_cfg();
    launch(c);
    while (!(status.phase == ACQ_PHASE_SEARCH && status.prn >= 5'd8)) @(negedge clk);
    repeat (1234) @(negedge clk);
    first_done = done_count;
    reset_unit(4);
    repeat (3) @(negedge clk);
    if (busy || done_count != first_done) log.error("busy or done after the reset");
    if (snap_read_lock) log.error("read lock still raised after the reset");
    exact_search(c, model, seen, cycles);
    end_test();
  endtask

  // Refused captures are retried with a new start index
  task automatic test_capture_refused(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    begin_test("capture_refused");
    scene = new(64'(seed) * 64'd1000 + 64'd16);
    void'(scene.add(31, 48.0, -2600.0, 5.5));
    c = base_cfg();
    c.prn_mask = 32'd1 << 30;
    c.bin_half_count = 6'd4;
    c.coherent = COHERENT_2MS;
    c.noncoherent_minus_one = 6'd2;
    refuse_requests = 3;
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    if (!status.capture_error) log.error("capture_error not set after refused requests");
    if (refused_requests < 3) log.error("fewer refusals than injected");
    end_test();
  endtask

  // Map of one PRN for the NumPy cross-check
  task automatic test_map_dump(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    string directory;
    int fd;
    begin_test("map_dump");
    if (!$value$plusargs("dump_dir=%s", directory)) directory = "build/acq";
    scene = new(64'(seed) * 64'd1000 + 64'd17);
    void'(scene.add(19, 46.0, -1300.0, 456.7));
    c = base_cfg();
    c.prn_mask = 32'd1 << 18;
    c.bin_half_count = 6'd3;
    c.noncoherent_minus_one = 6'd3;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    map_prn = 19;
    exact_search(c, model, seen, cycles);
    map_prn = 0;
    report_sats(seen);
    fd = $fopen({directory, "/map_truth.txt"}, "w");
    $fwrite(fd, "%0d %.3f %.1f\n", scene.sats[0].prn, scene.expected_code_phase(0), scene.sats[0].doppler_hz);
    $fclose(fd);
    end_test();
  endtask

  // Integration over several captures with code drift and the new measurement
  task automatic test_long_integration(int seed, bit refine);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int first;
    begin_test(refine ? "long_refine" : "long_integration");
    scene = new(64'(seed) * 64'd1000 + (refine ? 64'd21 : 64'd20));
    void'(scene.add(14, 44.0, 4200.0, 812.6));
    c = base_cfg();
    c.coherent = COHERENT_2MS;
    c.doppler_step = DOPPLER_STEP_250;
    c.bin_half_count = 6'd0;
    c.doppler_center = hz_to_nco(4250.0);
    c.noncoherent_minus_one = 6'd5;
    c.detect_ratio = 8'(USE_CASE_RATIO);
    c.refine_enable = refine;
    c.prn_mask = (32'd1 << 13) | (32'd1 << 21);
    first = scene.history.size();
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    $display("acq: %s: %0d captures taken for the search", test_name, scene.history.size() - first);
    if (!log.hit(scene, seen[13], 0, 250.0)) log.error("satellite missed in the long integration");
    end_test();
  endtask

  // Busy, done and status busy around a short search
  task automatic test_busy_done(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    begin_test("busy_done");
    scene = new(64'(seed) * 64'd1000 + 64'd18);
    c = base_cfg();
    c.prn_mask = 32'd1 << 3;
    c.bin_half_count = 6'd0;
    exact_search(c, model, seen, cycles);
    if (protocol_errors > 0) log.error($sformatf("%0d busy/done protocol errors", protocol_errors));
    end_test();
  endtask

  // One search with settings from plusargs, for reproducing a case
  task automatic test_directed(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int value;
    real doppler;
    begin_test("directed");
    scene = new(64'(seed) * 64'd1000 + 64'd19);
    c = base_cfg();
    c.prn_mask = 32'd1;
    if ($value$plusargs("coherent=%d", value)) c.coherent = coherent_e'(value);
    if ($value$plusargs("step=%d", value)) c.doppler_step = doppler_step_e'(value);
    if ($value$plusargs("half=%d", value)) c.bin_half_count = 6'(value);
    if ($value$plusargs("noncoherent=%d", value)) c.noncoherent_minus_one = 6'(value - 1);
    if ($value$plusargs("center=%d", value)) c.doppler_center = value;
    if ($value$plusargs("mask=%h", value)) c.prn_mask = value;
    if ($value$plusargs("refine=%d", value)) c.refine_enable = value[0];
    if ($value$plusargs("xcorr=%d", value)) c.xcorr_enable = value[0];
    if (!$value$plusargs("doppler=%f", doppler)) doppler = 0.0;
    for (int prn = 0; prn < PRN_COUNT; prn++) if (c.prn_mask[prn]) begin
      void'(scene.add(prn + 1, 48.0, doppler, 100.0 + 31.0 * prn));
      break;
    end
    exact_search(c, model, seen, cycles);
    report_sats(seen);
    end_test();
  endtask

  // Register and handover ports moved to different PRNs in one cycle
  task automatic test_result_ports(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles;
    int late;
    bit moved;
    begin_test("result_ports");
    scene = new(64'(seed) * 64'd1000 + 64'd29);
    void'(scene.add(5, 48.0, 700.0, 250.5));
    void'(scene.add(11, 46.0, -1500.0, 610.2));
    c = base_cfg();
    c.prn_mask = (32'd1 << 4) | (32'd1 << 10) | (32'd1 << 20);
    c.bin_half_count = 6'd2;
    c.refine_enable = 1'b1;
    exact_search(c, model, seen, cycles);

    // The register port answers after one cycle, the handover port after two or, behind a
    // register read in the same cycle, three, and it is marked fresh once it holds the entry
    late = 0;
    for (int prn = 0; prn < PRN_COUNT; prn++) begin
      @(negedge clk);
      moved = ffe_result_prn != PRN_W'(PRN_COUNT - 1 - prn);
      result_prn = PRN_W'(prn);
      ffe_result_prn = PRN_W'(PRN_COUNT - 1 - prn);
      @(negedge clk);
      if (result !== seen[prn]) log.error($sformatf("register port wrong one cycle after PRN %0d", prn + 1));
      if (moved && ffe_result_fresh) log.error($sformatf("handover port fresh one cycle after PRN %0d", PRN_COUNT - prn));
      @(negedge clk);
      if (!ffe_result_fresh) late++;
      @(negedge clk);
      if (!ffe_result_fresh || ffe_result !== seen[PRN_COUNT-1-prn])
        log.error($sformatf("handover port wrong three cycles after PRN %0d", PRN_COUNT - prn));
    end
    $display("acq: result_ports: %0d of %0d handover reads took the third cycle", late, PRN_COUNT);
    end_test();
  endtask

  // Abort while a capture is armed ahead of its start sample, then search at once
  task automatic test_snap_cancel(int seed);
    acq_cfg_t c;
    acq_model model;
    acq_result_t seen[PRN_COUNT];
    longint cycles, abort_cycle, start_cycle, wait_cycles;
    bit finished;
    int first_done, first_accepted;
    begin_test("snap_cancel");
    scene = new(64'(seed) * 64'd1000 + 64'd23);
    void'(scene.add(14, 48.0, 200.0, 400.3));
    c = base_cfg();
    c.prn_mask = 32'd1 << 13;
    c.bin_half_count = 6'd0;
    c.noncoherent_minus_one = 6'd19;

    // Run a long integration until its second capture is armed, 11 ms after the first
    first_done = done_count;
    first_accepted = accepted_requests;
    launch(c);
    while (accepted_requests < first_accepted + 2 && busy) @(negedge clk);
    @(negedge clk);
    if (!snap_busy || snap_running) log.error("second capture not armed ahead of its start");
    $display("acq: snap_cancel: capture armed %0d samples ahead, aborting", capture_start - strobes);

    // Abort and check that the armed capture is released
    abort = 1'b1;
    abort_cycle = cycle;
    @(negedge clk);
    abort = 1'b0;
    wait_done(first_done, finished);
    $display("acq: snap_cancel: done %0d cycles after the abort, %0d captures cancelled, snapshot busy %0b",
             finish_cycle - abort_cycle, cancelled_requests, snap_busy);
    if (snap_busy) log.error("snapshot still busy after the abort");

    // Search at once, which must capture without waiting for the old start sample
    c.noncoherent_minus_one = 6'd1;
    start_cycle = cycle;
    first_accepted = accepted_requests;
    exact_search(c, model, seen, cycles);
    wait_cycles = accept_cycle - start_cycle;
    $display("acq: snap_cancel: new capture accepted %0d cycles after the start", wait_cycles);
    if (accepted_requests == first_accepted || wait_cycles > 200)
      log.error($sformatf("new search waited %0d cycles for the snapshot", wait_cycles));
    report_sats(seen);
    if (!log.hit(scene, seen[13], 0, 500.0)) log.error("satellite missed by the search after the cancel");
    end_test();
  endtask

  task automatic run_test(string name, int seed);
    case (name)
      "exact_basic": test_exact_basic(seed);
      "exact_random": test_exact_random(seed, 6);
      "cold_timing": test_cold_timing(seed);
      "cold_timing_check": test_cold_timing_check(seed);
      "search_time_10": test_search_time_10(seed);
      "detect": test_detect(name, seed, 6);
      "detect_stats": test_detect(name, seed + 100, 40);
      "false_alarm": test_false_alarm(name, seed, 1, 4);
      "false_alarm_stats": test_false_alarm(name, seed + 100, 25, 4);
      "bit_edge_1ms": test_bit_edge(seed, 1'b0);
      "bit_edge_10ms": test_bit_edge(seed, 1'b1);
      "between_bins": test_between_bins(seed);
      "strong_xcorr": test_strong_xcorr(seed, 1'b0, 1'b0);
      "strong_with_weak": test_strong_xcorr(seed, 1'b1, 1'b0);
      "strong_xcorr_1ms": test_strong_xcorr(seed, 1'b0, 1'b1);
      "strong_with_weak_1ms": test_strong_xcorr(seed, 1'b1, 1'b1);
      "blind_zone": test_blind_zone(seed);
      "abort": test_abort(seed);
      "start_busy": test_start_busy(seed);
      "reset_mid": test_reset_mid(seed);
      "capture_refused": test_capture_refused(seed);
      "map_dump": test_map_dump(seed);
      "busy_done": test_busy_done(seed);
      "long_integration": test_long_integration(seed, 1'b0);
      "long_refine": test_long_integration(seed, 1'b1);
      "directed": test_directed(seed);
      "result_ports": test_result_ports(seed);
      "snap_cancel": test_snap_cancel(seed);
      default: begin
        test_name = name;
        $display("FAIL acq.%s: unknown test", name);
        total_failures++;
      end
    endcase
  endtask
