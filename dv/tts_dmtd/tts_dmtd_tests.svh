// DDMTD tests, included in DmtdBench

localparam int SWEEP_STEPS = 64;

// One helper cycle in cycles of the clock
function real resolution();
  return 1.0 / real'(1 << k_now);
endfunction

// Check the latest result's phase against the truth, with an allowance in helper cycles
function real check_phase(string what, real allowance);
  real measured;
  real truth;
  real error_cycles;
  dmtd_record_t record;
  record = monitor.records[$];
  measured = DmtdModel::phase_cycles(record.result.phase);
  truth = true_phase(record.time_ns);
  error_cycles = phase_error(record);
  if (DmtdModel::magnitude(error_cycles) >= allowance * resolution())
    error($sformatf(
          "%s: phase %0.6f cycles, true %0.6f, error %0.2f helper cycles",
          what,
          measured,
          truth,
          error_cycles / resolution()
          ));
  return error_cycles;
endfunction

// Sweep the reference over a whole cycle in 64 steps, through the wrap at half a cycle
task test_phase_sweep();
  int first;
  real worst;
  longint unwrap_start;
  longint unwrap_end;
  longint expected_advance;
  dmtd_record_t run[$];
  start(10, 0.137, 0.0);
  first = monitor.records.size();
  configure(10, 0, 1);
  wait_results(2, 4.0);
  unwrap_start = 0;
  worst = 0.0;
  for (int step = 0; step < SWEEP_STEPS; step++) begin
    real error_cycles;
    if (step > 0) ref_clock.shift(PERIOD_NS / SWEEP_STEPS);
    wait_results(2, 4.0);
    error_cycles = check_phase($sformatf("step %0d", step), 1.0);
    if (DmtdModel::magnitude(error_cycles) > worst) worst = DmtdModel::magnitude(error_cycles);
    if (step == 0) begin
      slice(first, run);
      unwrap_start = DmtdModel::run_unwrap(run);
    end
  end
  slice(first, run);
  unwrap_end = DmtdModel::run_unwrap(run);
  check_run("sweep run", first, 0);

  // Unwrap through the wrap: the running phase advances by the whole sweep
  expected_advance = longint'(65536 * (SWEEP_STEPS - 1) / SWEEP_STEPS);
  if (unwrap_end - unwrap_start > expected_advance + 2 * 64 ||
      unwrap_end - unwrap_start < expected_advance - 2 * 64)
    error($sformatf(
          "running phase advanced %0d, expected %0d", unwrap_end - unwrap_start, expected_advance));
  note("phase_sweep", $sformatf(
       "worst error %0.2f ps over %0d phases at N = 2^10 (resolution %0.2f ps), running phase advanced %0d in 2^-16 cycle",
       worst * PERIOD_NS * 1000.0,
       SWEEP_STEPS,
       resolution() * PERIOD_NS * 1000.0,
       unwrap_end - unwrap_start
       ));
endtask

// Average over M = 1, 4, 32 and 256 results while the phase drifts through the wrap
task test_averaging();
  int windows[4] = '{0, 2, 5, 8};
  start(10, 0.42, 0.4e-6);
  foreach (windows[i]) begin
    int  m;
    int  first;
    int  count;
    real worst;
    m = windows[i];
    if (i > 0) disable_unit();
    first = monitor.records.size();
    configure(10, m, 1);
    count = m == 8 ? 260 : 2 * (1 << m) + 3;
    wait_results(count, real'(count) + 4.0);
    check_run($sformatf("M = %0d", 1 << m), first, m);

    // Each average against the truth at its arrival, allowing one helper cycle and the drift
    // over its window
    worst = 0.0;
    for (int r = first; r < monitor.records.size(); r++) begin
      dmtd_record_t record;
      real average;
      real truth;
      real allowance;
      record = monitor.records[r];
      if (!record.result.average_valid) continue;
      average = real'($signed(record.result.average)) / 65536.0;
      truth   = 0.0;
      for (int j = r - (1 << m) + 1; j <= r; j++) begin
        truth += DmtdModel::wrap_cycles(
            true_phase(monitor.records[j].time_ns) - true_phase(record.time_ns));
      end
      truth = true_phase(record.time_ns) + truth / real'(1 << m);
      allowance = resolution() + 0.4e-6 * (n_helper + 1.0);
      if (DmtdModel::magnitude(DmtdModel::wrap_cycles(average - truth)) > allowance)
        error($sformatf("M = %0d: average %0.6f cycles, true mean %0.6f", 1 << m, average, truth));
      if (DmtdModel::magnitude(DmtdModel::wrap_cycles(average - truth)) > worst)
        worst = DmtdModel::magnitude(DmtdModel::wrap_cycles(average - truth));
    end
    note("averaging", $sformatf(
         "M = %0d: %0d results, worst average error %0.2f ps",
         1 << m,
         monitor.records.size() - first,
         worst * PERIOD_NS * 1000.0
         ));
  end
endtask

// Both beat periods for the local clock on frequency and 100 ppm either way
task test_periods();
  real offsets[3] = '{0.0, 100.0e-6, -100.0e-6};
  start(10, 0.2, 0.0);
  foreach (offsets[i]) begin
    int first;
    real local_expected;
    logic [31:0] value;
    bit refused;
    if (i > 0) disable_unit();
    local_clock.set_period(PERIOD_NS / (1.0 + offsets[i]));
    first = monitor.records.size();
    configure(10, 0, 1);
    wait_results(6, 10.0);
    local_expected = DmtdModel::local_period(n_helper, offsets[i]);
    for (int r = first; r < monitor.records.size(); r++) begin
      tts_dmtd_result_t result;
      result = monitor.records[r].result;
      if (result.ref_period != 0 && (result.ref_period > 1025 || result.ref_period < 1023))
        error($sformatf("reference period %0d, expected 1024", result.ref_period));
      if (r > first && result.ref_period == 0)
        error("reference period missing after the first result");
      if (result.local_period != 0 && (DmtdModel::magnitude(
              real'(result.local_period) - local_expected
          ) > 1.0))
        error($sformatf("local period %0d, expected %0.2f", result.local_period, local_expected));
      if (r > first && result.local_period == 0)
        error("local period missing after the first result");
      if (result.mismatch || result.local_range) error("a flag is set on good periods");
    end
    regs.read(ADDR_REF_PERIOD, value, refused);
    if (value != 32'(monitor.records[$].result.ref_period))
      error($sformatf("DMTD_REF_PERIOD reads %0d", value));
    regs.read(ADDR_LOCAL_PERIOD, value, refused);
    if (value != 32'(monitor.records[$].result.local_period))
      error($sformatf("DMTD_LOCAL_PERIOD reads %0d", value));
    note("periods", $sformatf(
         "offset %0.0f ppm: reference %0d, local %0d (expected %0.2f)",
         offsets[i] * 1.0e6,
         monitor.records[$].result.ref_period,
         monitor.records[$].result.local_period,
         local_expected
         ));
  end
endtask

// Stop one clock, see the beat lost, then restart it and see a new run
task test_lost(clock_e which);
  string name;
  real stop_time;
  real restart_time;
  real rise_cycles;
  real fall_cycles;
  int first;
  int results_at_lost;
  logic [31:0] value;
  bit refused;
  DmtdClock stopped;
  name = which == CLOCK_REF ? "lost_ref" : "lost_local";
  start(10, -0.3, 0.0);
  stopped = which == CLOCK_REF ? ref_clock : local_clock;
  configure(10, 2, 1);
  wait_results(6, 10.0);
  read_expect(ADDR_LOST_COUNT, 0, "before the loss");
  read_expect(ADDR_STATUS, {16'd0, monitor.records[$].result.seq, 8'd0}, "status before the loss");

  // Stop, and wait for the lost flag in the core
  stop_time = $realtime;
  stopped.stop();
  rise_cycles = 0.0;
  if (which == CLOCK_REF) begin
    while (!vif.lost && $realtime < stop_time + helper_cycles(4096)) @(negedge vif.clk);
    rise_cycles = ($realtime - stop_time) / helper_cycles(1);
    if (!vif.lost) error("no lost flag");
    if (rise_cycles < 1024.0 || rise_cycles > 2048.0 + 32.0)
      error($sformatf("lost flag %0.0f helper cycles after the stop", rise_cycles));
    results_at_lost = monitor.records.size();
    regs.read(ADDR_STATUS, value, refused);
    if (value[1:0] != 2'b01) error($sformatf("status 0x%08h while the reference is lost", value));
    #(helper_cycles(2048));
    if (monitor.records.size() != results_at_lost) error("a result while lost");
  end else begin
    // The core stops with the local clock, so it sees the flag when the clock returns
    #(helper_cycles(4096));
  end
  restart_time = $realtime;
  stopped.start();
  if (which == CLOCK_LOCAL) begin
    repeat (3) @(negedge vif.clk);
    if (!vif.lost) error("no lost flag after the local clock returned");
    regs.read(ADDR_STATUS, value, refused);
    if (value[1:0] != 2'b10) error($sformatf("status 0x%08h while the local beat is lost", value));
  end

  // Recovery: the first rise of the beat is ignored, the flag falls at the second, and a new
  // run starts
  while (vif.lost && $realtime < restart_time + helper_cycles(4096)) @(negedge vif.clk);
  fall_cycles = ($realtime - restart_time) / helper_cycles(1);
  if (vif.lost) error("lost flag still high after the clock returned");
  if (fall_cycles > 2.0 * 1024.0 + 40.0)
    error($sformatf("lost flag fell %0.0f helper cycles after the restart", fall_cycles));
  first = monitor.records.size();
  wait_results(9, 12.0);
  check_run("run after recovery", first, 2);
  for (int r = first; r < monitor.records.size(); r++) begin
    tts_dmtd_result_t result;
    real error_cycles;
    result = monitor.records[r].result;
    error_cycles = phase_error(monitor.records[r]) / resolution();
    if (DmtdModel::magnitude(error_cycles) >= 1.0)
      error($sformatf(
            "result %0d after recovery: phase error %0.1f helper cycles", r - first, error_cycles));
    if (result.mismatch || result.local_range)
      error($sformatf(
            "result %0d after recovery: mismatch %0d, local range %0d",
            r - first,
            result.mismatch,
            result.local_range
            ));
  end
  if (monitor.mismatch_events != 0) error("mismatch raised by the recovery");
  read_expect(ADDR_LOST_COUNT, 1, "after one loss");
  if (monitor.lost_events != 1) error($sformatf("%0d lost events", monitor.lost_events));
  if (which == CLOCK_REF)
    note(name, $sformatf("lost flag rose %0.0f helper cycles after the stop", rise_cycles));
  note(name, $sformatf("lost flag fell %0.0f helper cycles after the restart", fall_cycles));
endtask

// T1: no mismatch at 10 ppm local offset at N = 2^14, and a wrong helper flagged
task test_mismatch();
  real offsets [2] = '{10.0e-6, -10.0e-6};
  real ratios  [3] = '{1152.0, 1056.0, 1100.0};
  bit  expected[3] = '{1'b1, 1'b0, 1'b1};
  start(14, 0.1, 0.0);
  foreach (offsets[i]) begin
    int  first;
    real local_expected;
    if (i > 0) disable_unit();
    local_clock.set_period(PERIOD_NS / (1.0 + offsets[i]));
    first = monitor.records.size();
    configure(14, 0, 1);
    wait_results(5, 8.0);
    local_expected = DmtdModel::local_period(n_helper, offsets[i]);
    for (int r = first; r < monitor.records.size(); r++) begin
      tts_dmtd_result_t result;
      result = monitor.records[r].result;
      if (result.mismatch) error($sformatf("mismatch at %0.0f ppm", offsets[i] * 1.0e6));
      if (result.local_range) error($sformatf("local range at %0.0f ppm", offsets[i] * 1.0e6));
      if (result.local_period != 0 && DmtdModel::magnitude(
              real'(result.local_period) - local_expected
          ) > 1.0)
        error($sformatf("local period %0d, expected %0.2f", result.local_period, local_expected));
    end
    note("mismatch", $sformatf(
         "N = 2^14 at %0.0f ppm: local period %0d (expected %0.2f), no mismatch",
         offsets[i] * 1.0e6,
         monitor.records[$].result.local_period,
         local_expected
         ));
  end
  if (monitor.mismatch_cycles != 0 || monitor.mismatch_events != 0)
    error("mismatch level at a good helper ratio");

  // Wrong helper ratios at N = 2^10
  disable_unit();
  local_clock.set_period(PERIOD_NS);
  set_helper(1024.0);
  configure(10, 0, 1);
  foreach (ratios[i]) begin
    logic [31:0] value;
    bit refused;
    set_helper(ratios[i]);
    wait_results(4, 6.0);
    repeat (4) @(negedge vif.clk);
    if (monitor.records[$].result.mismatch != expected[i] || vif.mismatch != expected[i])
      error($sformatf(
            "helper for N = %0.0f: mismatch %0d, level %0d",
            ratios[i],
            monitor.records[$].result.mismatch,
            vif.mismatch
            ));
    if (DmtdModel::magnitude(real'(monitor.records[$].result.ref_period) - ratios[i]) > 1.0)
      error($sformatf(
            "reference period %0d for a helper at N = %0.0f",
            monitor.records[$].result.ref_period,
            ratios[i]
            ));
    regs.read(ADDR_STATUS, value, refused);
    if (value[2] != expected[i]) error($sformatf("status 0x%08h", value));
  end
  if (monitor.mismatch_events != 2)
    error($sformatf("%0d mismatch events for two rises", monitor.mismatch_events));
endtask

// The local range flag on either side of the pull-in range at N = 2^10
task test_local_range();
  real offsets[3] = '{400.0e-6, -300.0e-6, -350.0e-6};
  start(10, 0.0, 0.0);
  configure(10, 0, 1);
  foreach (offsets[i]) begin
    real period;
    bit expected;
    logic [31:0] value;
    bit refused;
    local_clock.set_period(PERIOD_NS / (1.0 + offsets[i]));
    wait_results(4, 6.0);
    repeat (4) @(negedge vif.clk);
    period   = DmtdModel::local_period(n_helper, offsets[i]);
    expected = DmtdModel::local_range(int'(monitor.records[$].result.local_period), 10);
    if (DmtdModel::magnitude(real'(monitor.records[$].result.local_period) - period) > 1.0)
      error($sformatf(
            "local period %0d for an expected %0.1f", monitor.records[$].result.local_period, period
            ));
    if (monitor.records[$].result.local_range != expected)
      error($sformatf(
            "offset %0.0f ppm: local_range %0d for period %0d",
            offsets[i] * 1.0e6,
            monitor.records[$].result.local_range,
            monitor.records[$].result.local_period
            ));
    regs.read(ADDR_STATUS, value, refused);
    if (value[3] != expected || value[2]) error($sformatf("status 0x%08h", value));
    note("local_range", $sformatf(
         "offset %0.0f ppm: local period %0d, flag %0d",
         offsets[i] * 1.0e6,
         monitor.records[$].result.local_period,
         monitor.records[$].result.local_range
         ));
  end
endtask

// N = 2^10, 2^12 and 2^16 at two phases each
task test_k_range();
  int ks[3] = '{10, 12, 16};
  real phases[2] = '{0.3, -0.45};
  start(10, phases[0], 0.0);
  foreach (ks[i]) begin
    if (i > 0) disable_unit();
    set_helper(real'(1 << ks[i]));
    configure(ks[i], 0, 1);
    foreach (phases[p]) begin
      real error_cycles;
      if (p > 0) ref_clock.shift((phases[p] - phases[p-1]) * PERIOD_NS + PERIOD_NS);
      wait_results(2, 4.0);
      error_cycles = check_phase($sformatf("k = %0d", ks[i]), 1.0);
      if (monitor.records[$].result.ref_period != 18'(1 << ks[i]))
        error($sformatf("k = %0d: reference period %0d", ks[i], monitor.records[$].result.ref_period
              ));
      note("k_range", $sformatf(
           "k = %0d, phase %0.2f: error %0.3f ps (resolution %0.3f ps)",
           ks[i],
           phases[p],
           error_cycles * PERIOD_NS * 1000.0,
           resolution() * PERIOD_NS * 1000.0
           ));
    end
    ref_clock.shift((phases[0] - phases[1]) * PERIOD_NS + PERIOD_NS);
  end
endtask

// Jittery clocks: a threshold of 1 makes extra edges, a threshold of 8 does not
task test_glitch();
  localparam real JITTER_NS = 0.010;
  real allowance;
  real worst;
  real sum_squares;
  int  first;
  int  spurious;
  int  count;
  start(10, 0.21, 0.0);
  local_clock.jitter = JITTER_NS;
  ref_clock.jitter = JITTER_NS;
  helper_clock.jitter = JITTER_NS;

  // Eight standard deviations of a clock edge against a helper edge, plus one helper cycle
  allowance = 1.0 + 8.0 * JITTER_NS * $sqrt(2.0) / (PERIOD_NS * resolution());

  // Threshold 1: the jitter must make glitches, or this test shows nothing
  first = monitor.records.size();
  configure(10, 0, 1);
  wait_beats(12.0);
  spurious = 0;
  for (int r = first + 1; r < monitor.records.size(); r++) begin
    int period;
    period = int'(monitor.records[r].result.ref_period);
    if (period < 1024 - 64 || period > 1024 + 64) spurious++;
  end
  count = monitor.records.size() - first;
  if (spurious == 0 && count <= 13) error("threshold 1 showed no glitch, the jitter is too small");
  note("glitch", $sformatf(
       "threshold 1: %0d results in 12 beats, %0d with a bad period", count, spurious));

  // Threshold 8
  disable_unit();
  first = monitor.records.size();
  configure(10, 4, 8);
  wait_results(40, 44.0);
  worst = 0.0;
  sum_squares = 0.0;
  for (int r = first; r < monitor.records.size(); r++) begin
    real error_cycles;
    tts_dmtd_result_t result;
    result = monitor.records[r].result;
    error_cycles = phase_error(monitor.records[r]);
    if (DmtdModel::magnitude(error_cycles) > worst) worst = DmtdModel::magnitude(error_cycles);
    sum_squares += error_cycles * error_cycles;
    if (DmtdModel::magnitude(error_cycles) > allowance * resolution())
      error($sformatf("threshold 8: error %0.1f helper cycles", error_cycles / resolution()));
    if (r > first && (result.ref_period < 18'(1024 - int'(2.0 * allowance)) ||
                      result.ref_period > 18'(1024 + int'(2.0 * allowance))))
      error($sformatf("threshold 8: reference period %0d", result.ref_period));
    if (result.mismatch) error("threshold 8: mismatch");
  end
  check_run("threshold 8 run", first, 4);
  count = monitor.records.size() - first;
  note("glitch", $sformatf(
       "threshold 8, 10 ps RMS on every clock: %0d results, RMS error %0.2f ps, worst %0.2f ps (allowance %0.1f ps)",
       count,
       $sqrt(
           sum_squares / real'(count)
       ) * PERIOD_NS * 1000.0,
       worst * PERIOD_NS * 1000.0,
       allowance * resolution() * PERIOD_NS * 1000.0
       ));
endtask

// Check that no result came twice or torn: every phase is right, and the numbers rise inside
// each helper run, which starts again at 0 after a helper reset
task check_segments(string what, int from);
  for (int r = from; r < monitor.records.size(); r++) begin
    tts_dmtd_result_t result;
    real error_cycles;
    result = monitor.records[r].result;
    error_cycles = phase_error(monitor.records[r]);
    if (DmtdModel::magnitude(error_cycles) >= resolution())
      error($sformatf(
            "%s: result %0d has phase error %0.2f helper cycles",
            what,
            result.seq,
            error_cycles / resolution()
            ));
    if (r > from && result.seq != 0 && result.seq <= monitor.records[r-1].result.seq)
      error($sformatf("%s: result %0d after %0d", what, result.seq, monitor.records[r-1].result.seq
            ));
  end
endtask

// Helper resets timed into transfers
task test_reset_helper();
  int first;
  start(10, 0.41, 0.0);
  first = monitor.records.size();
  configure(10, 2, 2);
  wait_results(4, 6.0);
  for (int round = 0; round < 10; round++) begin
    int offset;
    int length;
    int at_request;
    int restart;
    int copies;
    logic [7:0] in_flight;
    real release_time;
    string fate;
    string point;

    // Rounds 0 to 5 reset the helper just after the crossing's request rises, rounds 6 to 9
    // while the result is still in the helper's stages
    offset = round % 6;
    length = 1 + rng.below(12);
    if (round < 6) @(posedge vif.probe_request);
    else @(posedge vif.probe_edge);
    point = round < 6 ? "request" : "reference edge";
    at_request = monitor.records.size();
    in_flight = monitor.records[$].result.seq + 8'd1;
    repeat (offset) @(negedge vif.clk_dmtd);
    @(negedge vif.clk_dmtd) vif.dmtd_rst_n = 1'b0;
    repeat (length) @(negedge vif.clk_dmtd);
    repeat (4) @(negedge vif.clk);
    if (!vif.lost) error($sformatf("round %0d: no lost flag during the reset", round));
    vif.dmtd_rst_n = 1'b1;
    release_time   = $realtime;
    repeat (3) @(negedge vif.clk);
    if (!vif.lost) error($sformatf("round %0d: no lost flag after the reset", round));

    // The result in flight arrives whole or not at all, then the numbering restarts at 0
    wait_results(4, 6.0);
    restart = -1;
    for (int r = at_request; r < monitor.records.size(); r++) begin
      if (monitor.records[r].result.seq == 0) begin
        restart = r;
        break;
      end
    end
    copies = 0;
    for (int r = at_request; r < monitor.records.size() && r != restart; r++) begin
      if (monitor.records[r].result.seq == in_flight) copies++;
      else
        error($sformatf(
              "round %0d: result %0d before the restart", round, monitor.records[r].result.seq));
    end
    if (copies > 1)
      error($sformatf("round %0d: result %0d delivered %0d times", round, in_flight, copies));
    if (restart < 0) begin
      error($sformatf("round %0d: numbering did not restart", round));
    end else begin
      if (monitor.records[restart].time_ns > release_time + helper_cycles(3.0 * 1025.0))
        error($sformatf(
              "round %0d: first result %0.0f helper cycles after the reset",
              round,
              (monitor.records[restart].time_ns - release_time) / helper_cycles(
                  1
              )
              ));
      check_run($sformatf("round %0d", round), restart, 2);
    end
    fate = copies == 0 ? "dropped" : "delivered";
    note("reset_helper", $sformatf(
         "round %0d: reset %0d helper cycles after the %0s for %0d cycles, that result %0s",
         round,
         offset,
         point,
         length,
         fate
         ));
  end
  check_segments("helper resets", first);

  // Every helper reset during a run counts as one loss
  read_expect(ADDR_LOST_COUNT, 10, "after ten helper resets");
  if (monitor.lost_events != 10)
    error($sformatf("%0d lost events for ten helper resets", monitor.lost_events));
endtask

// Core resets timed into transfers
task test_reset_core();
  int first;
  start(10, -0.17, 0.0);
  first = monitor.records.size();
  configure(10, 2, 1);
  wait_results(4, 6.0);
  for (int round = 0; round < 5; round++) begin
    int offset;
    int length;
    int at_reset;
    logic [7:0] last_seq;
    offset   = round;
    length   = 1 + rng.below(8);
    last_seq = monitor.records[$].result.seq;
    @(posedge vif.probe_request);
    repeat (offset) @(posedge vif.clk);
    @(posedge vif.clk);
    #0.1;
    vif.rst_n = 1'b0;
    vif.reg_req = '0;
    vif.reg_setup = '0;
    at_reset = monitor.records.size();
    repeat (length) @(posedge vif.clk);
    #0.1;
    vif.rst_n = 1'b1;

    // The first access after the reset is served, with reset values
    read_expect(ADDR_CTRL, 32'h0004_00A0, "first access after the core reset");
    read_expect(ADDR_PHASE, 32'h0, "phase after the core reset");
    if (vif.enabled) error("enabled after the core reset");
    #(helper_cycles(200));
    if (monitor.records.size() != at_reset)
      error($sformatf(
            "round %0d: %0d results after the core reset", round, monitor.records.size() - at_reset
            ));
    read_expect(ADDR_STATUS, 32'h0000_0003, "status while disabled");

    // Enable again: a new run, numbered on from the helper
    configure(10, 2, 1);
    wait_results(5, 8.0);
    if (monitor.records.size() > at_reset) begin
      if (monitor.records[at_reset].result.delta != 0)
        error($sformatf("round %0d: first result after the reset is not a new run", round));
      if (monitor.records[at_reset].result.seq == last_seq)
        error($sformatf("round %0d: result %0d repeated", round, last_seq));
      check_run($sformatf("round %0d", round), at_reset, 2);
    end
    note("reset_core", $sformatf(
         "round %0d: reset %0d cycles after the request for %0d cycles", round, offset, length));
  end
  check_segments("core resets", first);
endtask

// Core resets in the first cycles after an enable, while the helper may be starting its run
task test_reset_core_start();
  start(10, 0.35, 0.0);
  for (int round = 0; round < 8; round++) begin
    int at_reset;
    int length;
    length = 1 + round / 4;

    // Enable with a threshold other than its reset value, then reset the core a few cycles later
    configure(10, 2, 1);
    repeat (round) @(posedge vif.clk);
    #0.1;
    vif.rst_n = 1'b0;
    vif.reg_req = '0;
    vif.reg_setup = '0;
    at_reset = monitor.records.size();
    repeat (length) @(posedge vif.clk);
    #0.1;
    vif.rst_n = 1'b1;

    // Check the first access, then that nothing crosses while disabled
    read_expect(ADDR_CTRL, 32'h0004_00A0, "first access after the core reset");
    if (vif.enabled) error($sformatf("round %0d: enabled after the core reset", round));
    #(helper_cycles(200));
    if (monitor.records.size() != at_reset)
      error($sformatf(
            "round %0d: %0d results after the core reset", round, monitor.records.size() - at_reset
            ));

    // Enable again and expect a new run
    configure(10, 2, 1);
    wait_results(3, 6.0);
    if (monitor.records.size() > at_reset) begin
      if (monitor.records[at_reset].result.delta != 0)
        error($sformatf("round %0d: first result after the reset is not a new run", round));
      check_run($sformatf("round %0d", round), at_reset, 2);
    end
    disable_unit();
    #(helper_cycles(20));
    note("reset_core_start", $sformatf(
         "round %0d: reset %0d cycles after the enable for %0d cycles, %0d results since",
         round,
         round,
         length,
         monitor.records.size() - at_reset
         ));
  end
endtask

// Reset values, refusals, read-only registers and the holding register
task test_registers();
  logic [31:0] value;
  bit refused;
  logic [11:0] read_only[8] = '{
      ADDR_STATUS,
      ADDR_PHASE,
      ADDR_DELTA,
      ADDR_AVERAGE_LO,
      ADDR_AVERAGE_HI,
      ADDR_REF_PERIOD,
      ADDR_LOCAL_PERIOD,
      ADDR_LOST_COUNT
  };
  logic [11:0] unmapped[4] = '{12'h424, 12'h43C, 12'h480, 12'h4FC};
  start(10, -0.25, 0.0);

  // Reset values
  read_expect(ADDR_CTRL, 32'h0004_00A0, "reset");
  read_expect(ADDR_STATUS, 32'h0000_0003, "reset");
  foreach (read_only[i]) if (read_only[i] != ADDR_STATUS) read_expect(read_only[i], 0, "reset");

  // Field ranges
  write_expect(ADDR_CTRL, ctrl_word(0, 9, 0, 4), 1, "K = 9");
  write_expect(ADDR_CTRL, ctrl_word(0, 17, 0, 4), 1, "K = 17");
  write_expect(ADDR_CTRL, ctrl_word(0, 0, 0, 4), 1, "K = 0");
  write_expect(ADDR_CTRL, ctrl_word(0, 31, 0, 4), 1, "K = 31");
  write_expect(ADDR_CTRL, ctrl_word(0, 10, 9, 4), 1, "M = 9");
  write_expect(ADDR_CTRL, ctrl_word(0, 10, 15, 4), 1, "M = 15");
  write_expect(ADDR_CTRL, ctrl_word(0, 10, 0, 0), 1, "GLITCH = 0");
  read_expect(ADDR_CTRL, 32'h0004_00A0, "after refused writes");
  write_expect(ADDR_CTRL, ctrl_word(0, 16, 8, 255), 0, "K = 16, M = 8, GLITCH = 255");
  read_expect(ADDR_CTRL, ctrl_word(0, 16, 8, 255), "K = 16");
  if (vif.k != 5'd16) error($sformatf("o_k %0d", vif.k));

  // Unused bits read as zero
  write_expect(ADDR_CTRL, ctrl_word(0, 10, 0, 1) | 32'hFF00_000E, 0, "unused bits");
  read_expect(ADDR_CTRL, ctrl_word(0, 10, 0, 1), "unused bits");

  // Fields frozen while enabled, before or after the write
  write_expect(ADDR_CTRL, ctrl_word(1, 11, 0, 1), 1, "enable with a new K");
  write_expect(ADDR_CTRL, ctrl_word(1, 10, 0, 1), 0, "enable");
  if (!vif.enabled) error("o_enabled low after the enable");
  write_expect(ADDR_CTRL, ctrl_word(1, 11, 0, 1), 1, "new K while enabled");
  write_expect(ADDR_CTRL, ctrl_word(1, 10, 1, 1), 1, "new M while enabled");
  write_expect(ADDR_CTRL, ctrl_word(1, 10, 0, 2), 1, "new GLITCH while enabled");
  write_expect(ADDR_CTRL, ctrl_word(0, 11, 0, 1), 1, "disable with a new K");
  read_expect(ADDR_CTRL, ctrl_word(1, 10, 0, 1), "after refused writes while enabled");

  // Read-only and unmapped addresses
  foreach (read_only[i]) write_expect(read_only[i], 32'hFFFF_FFFF, 1, "read-only register");
  foreach (unmapped[i]) begin
    write_expect(unmapped[i], 32'h1, 1, "unmapped address");
    regs.read(unmapped[i], value, refused);
    if (!refused || value != 0)
      error($sformatf("read of 0x%03h: 0x%08h, refused %0d", unmapped[i], value, refused));
  end

  // Latest result and the holding register of the average
  wait_results(3, 5.0);
  read_expect(ADDR_AVERAGE_HI, 0, "holding register before a low read");
  regs.read(ADDR_AVERAGE_LO, value, refused);
  if (value != monitor.records[$].result.average[31:0])
    error($sformatf("DMTD_AVERAGE_LO 0x%08h", value));
  read_expect(ADDR_AVERAGE_HI, {16'd0, monitor.records[$].result.average[47:32]},
              "holding register");
  if (monitor.records[$].result.average[47:32] != 16'hFFFF)
    error("average not negative, the holding register is not shown holding ones");
  read_expect(ADDR_PHASE, {16'd0, monitor.records[$].result.phase}, "DMTD_PHASE");
  read_expect(ADDR_DELTA, 32'(monitor.records[$].result.delta), "DMTD_DELTA");
  write_expect(ADDR_CTRL, ctrl_word(0, 10, 0, 1), 0, "disable");
  repeat (6) @(negedge vif.clk);
  read_expect(ADDR_STATUS, {16'd0, monitor.records[$].result.seq, 8'd3}, "status disabled");
endtask

// The handshake crossing with random clocks and resets, checked by its proof's properties and
// by a scoreboard of every item
task test_handshake();
  localparam int STEPS = 200_000;
  int src_since_dst;
  int delivered;
  int clean_delivered;
  int src_resets;
  int dst_resets;
  int next_item;
  int last_delivered;
  bit clean[int];
  bit accepted[int];
  bit src_clk_q;
  bit dst_clk_q;
  bit src_rst_q;
  bit dst_rst_q;
  bit valid_q;
  bit ready_q;
  bit dst_valid_q;
  logic [31:0] dst_data_q;
  logic [29:0] payload_q;
  int power_up;
  real src_rate;
  real dst_rate;
  src_since_dst = 0;
  delivered = 0;
  clean_delivered = 0;
  src_resets = 0;
  dst_resets = 0;
  next_item = 0;
  last_delivered = -1;
  power_up = 400;
  src_rate = 0.5;
  dst_rate = 0.5;
  for (int step = 0; step < STEPS; step++) begin
    bit src_rise;
    bit dst_rise;
    if (step % 2000 == 0) begin
      src_rate = 0.15 + 0.7 * rng.uniform();
      dst_rate = 0.15 + 0.7 * rng.uniform();
    end

    // Values of the previous step
    src_clk_q = vif.hs_src_clk;
    dst_clk_q = vif.hs_dst_clk;
    src_rst_q = vif.hs_src_rst_n;
    dst_rst_q = vif.hs_dst_rst_n;
    valid_q = vif.hs_valid;
    ready_q = vif.hs_ready;
    payload_q = vif.hs_payload;
    dst_valid_q = vif.hs_dst_valid;
    dst_data_q = vif.hs_dst_data;

    // Clocks, with the source at most twice as fast as the destination
    #1.0;
    if (rng.uniform() < src_rate && !(!src_clk_q && src_since_dst >= 2))
      vif.hs_src_clk = !vif.hs_src_clk;
    if (rng.uniform() < dst_rate) vif.hs_dst_clk = !vif.hs_dst_clk;
    src_rise = vif.hs_src_clk && !src_clk_q;
    dst_rise = vif.hs_dst_clk && !dst_clk_q;
    if (dst_rise) src_since_dst = src_rise ? 1 : 0;
    else if (src_rise) src_since_dst++;

    // Score what the edges of this step did
    if (src_rise && !src_rst_q || dst_rise && !dst_rst_q) foreach (clean[i]) clean[i] = 0;
    if (src_rise && !src_rst_q && power_up == 0) src_resets++;
    if (dst_rise && !dst_rst_q && power_up == 0) dst_resets++;
    if (src_rise && src_rst_q && valid_q && ready_q) begin
      accepted[int'(payload_q)] = 1;
      clean[int'(payload_q)] = dst_rst_q;
      next_item++;
    end
    if (dst_rise && dst_rst_q && dst_valid_q) begin
      int item;
      item = int'(dst_data_q[29:0]);
      delivered++;
      if (!accepted.exists(item))
        error($sformatf("handshake: item %0d delivered unaccepted", item));
      if (item <= last_delivered)
        error($sformatf("handshake: item %0d delivered after %0d", item, last_delivered));
      for (int i = last_delivered + 1; i < item; i++)
      if (clean.exists(i) && clean[i]) error($sformatf("handshake: clean item %0d skipped", i));
      if (clean.exists(item) && clean[item]) clean_delivered++;
      last_delivered = item;
    end

    // Inputs, then the ghost clock of the harness
    #1.0;
    if (power_up > 0) begin
      power_up--;
      vif.hs_src_rst_n = power_up == 0;
      vif.hs_dst_rst_n = power_up == 0;
    end else begin
      if (rng.below(3000) == 0) vif.hs_src_rst_n = 1'b0;
      else if (!vif.hs_src_rst_n && rng.below(6) == 0) vif.hs_src_rst_n = 1'b1;
      if (rng.below(3000) == 0) vif.hs_dst_rst_n = 1'b0;
      else if (!vif.hs_dst_rst_n && rng.below(6) == 0) vif.hs_dst_rst_n = 1'b1;
    end
    vif.hs_valid = rng.below(4) != 0;
    vif.hs_payload = 30'(next_item);
    vif.hs_pick = step > 1000 && rng.below(50) == 0;
    #1.0 vif.hs_gclk = 1'b1;
    #4.0 vif.hs_gclk = 1'b0;
    #3.0;
  end
  note("handshake", $sformatf(
       "%0d steps: %0d items accepted, %0d delivered, %0d of them clean, %0d source and %0d destination resets",
       STEPS,
       next_item,
       delivered,
       clean_delivered,
       src_resets,
       dst_resets
       ));
  if (clean_delivered < 1000 || src_resets < 10 || dst_resets < 10)
    error("too little traffic or too few resets");
endtask

// Disable and enable again back to back, at points around a result in flight
task test_quick_reenable();
  start(10, 0.3, 0.0);
  configure(10, 0, 1);
  wait_results(4, 6.0);
  read_expect(ADDR_LOST_COUNT, 0, "before the first round");
  for (int round = 0; round < 12; round++) begin
    int at_disable;
    int at_enable;
    logic [7:0] last_seq;
    wait_results(2, 4.0);
    last_seq = monitor.records[$].result.seq;

    // Stop a few cycles after a reference edge, while its result is being formed or taken
    @(posedge vif.probe_edge);
    repeat (round) @(posedge vif.clk);
    write_expect(ADDR_CTRL, ctrl_word(1'b0, 10, 0, 1), 1'b0, "quick disable");
    @(negedge vif.clk);
    at_disable = monitor.records.size();
    write_expect(ADDR_CTRL, ctrl_word(1'b1, 10, 0, 1), 1'b0, "quick enable");
    at_enable = monitor.records.size();
    if (at_enable != at_disable)
      error($sformatf("round %0d: a result arrived while disabled", round));

    // No result of the old run may follow, and the new run's results come a beat later at most
    #(helper_cycles(300));
    if (monitor.records.size() != at_enable)
      error($sformatf(
            "round %0d: result %0d crossed after the re-enable, last before it %0d",
            round,
            monitor.records[at_enable].result.seq,
            last_seq
            ));
    wait_results(3, 5.0);
    if (monitor.records.size() > at_enable && monitor.records[at_enable].result.delta != 0)
      error($sformatf("round %0d: first result after the re-enable is not a new run", round));
    note("quick_reenable", $sformatf(
         "round %0d: stopped %0d cycles after a reference edge, %0d results since",
         round,
         round,
         monitor.records.size() - at_enable
         ));
  end
  read_expect(ADDR_LOST_COUNT, 0, "after quick re-enables");
  if (monitor.lost_events != 0)
    error($sformatf("%0d lost events from re-enables", monitor.lost_events));
endtask

// A bad helper ratio sets both flags, which must read 0 after a core reset or a disable
task test_reset_flags();
  logic [31:0] value;
  bit refused;
  start(10, 0.2, 0.0);
  set_helper(10.0);
  for (int round = 0; round < 4; round++) begin
    int events;
    int length;
    int flagged;
    configure(10, 0, 1);
    wait_results(8, 40.0);
    repeat (8) @(negedge vif.clk);
    regs.read(ADDR_STATUS, value, refused);
    if (value[3:0] != 4'hC || !vif.mismatch)
      error($sformatf("round %0d: status 0x%08h with a helper at f/1.1", round, value));

    // Reset the core for a few cycles, or disable by a write in odd rounds
    events = monitor.mismatch_events;
    length = 1 + round / 2;
    if (round % 2 == 0) begin
      @(posedge vif.clk);
      #0.1;
      vif.rst_n = 1'b0;
      repeat (length) @(posedge vif.clk);
      #0.1;
      vif.rst_n = 1'b1;
    end else begin
      disable_unit();
    end
    regs.read(ADDR_STATUS, value, refused);
    if (value[3:0] != 4'h3)
      error($sformatf("round %0d: first status read 0x%08h while disabled", round, value));
    flagged = 0;
    repeat (40) begin
      @(negedge vif.clk);
      if (vif.mismatch) flagged++;
    end
    regs.read(ADDR_STATUS, value, refused);
    if (value[3:0] != 4'h3)
      error($sformatf("round %0d: status 0x%08h while disabled", round, value));
    if (flagged != 0)
      error($sformatf("round %0d: mismatch level for %0d cycles while disabled", round, flagged));
    if (monitor.mismatch_events != events)
      error($sformatf(
            "round %0d: %0d mismatch events while disabled", round, monitor.mismatch_events - events
            ));
    note("reset_flags", $sformatf(
         "round %0d: %s, flags read 0 while disabled",
         round,
         round % 2 == 0 ? $sformatf(
             "core reset of %0d cycles", length
         ) : "disable by a write"
         ));
  end
endtask

localparam int FIELD_ROUNDS = 40;
localparam int FIELD_SETS = 4;
localparam int OLD_GLITCH = 3;

function real fraction(real x);
  return x - $floor(x);
endfunction

// Helper cycles since the latest helper rise, at a time
function real helper_phase_at(real at);
  return fraction(helper_clock.phase_at(at));
endfunction

// Helper cycles from the first high sample of the reference beat's latest rise to a time, or -1
function real beat_latency(real at);
  real helper_phase;
  real rise;
  helper_phase = helper_clock.phase_at(at);
  rise = $floor(helper_phase);
  repeat (2 * int'(n_helper)) begin
    real sample;
    real previous;
    sample   = fraction(ref_clock.phase_at(at - helper_cycles(helper_phase - rise)));
    previous = fraction(ref_clock.phase_at(at - helper_cycles(helper_phase - rise + 1.0)));
    if (sample < 0.5 && previous >= 0.5) return helper_phase - rise;
    rise -= 1.0;
  end
  return -1.0;
endfunction

// Wait for the core edge from which the next write's access cycle ends with the helper at a
// phase. The phase steps back by 1/(N + 1) of a helper cycle every core cycle.
task align_helper(real target);
  real period;
  period = local_clock.get_period();
  for (int cycle = 0; cycle <= 2 * (int'(n_helper) + 1); cycle++) begin
    real rise_time;
    @(posedge vif.clk);
    rise_time = $realtime;
    if (DmtdModel::magnitude(
            DmtdModel::wrap_cycles(helper_phase_at(rise_time + 2.0 * period) - target)
        ) < 1.0 / (n_helper + 1.0)) begin
      #0.1;
      return;
    end
  end
  error($sformatf("no core edge with the helper at %0.3f of its cycle", target));
endtask

// One round of back-to-back DMTD_CTRL writes ending with new fields while disabled, and
// optionally a run on the new fields
task field_round(int order, int round, real target, bit run_new, real baseline, ref real phases[$]);
  int new_m[FIELD_SETS] = '{8, 2, 3, 1};
  int new_glitch[FIELD_SETS] = '{6, 5, 8, 6};
  logic [31:0] words[$];
  int idle[$];
  int cycles[$];
  real taken[$];
  int m;
  int glitch;
  int at_start;
  int at_disable;
  real period;
  real phase;
  string what;
  string outcome;
  m = new_m[round%FIELD_SETS];
  glitch = new_glitch[round%FIELD_SETS];
  period = local_clock.get_period();
  what = $sformatf("order %0d round %0d", order, round);

  // Write the old fields and stay stopped
  write_expect(ADDR_CTRL, ctrl_word(1'b0, 10, 0, OLD_GLITCH), 1'b0, {what, ": old fields"});
  #(helper_cycles(400));

  // List the writes, the idle cycles before each and the completion cycles
  if (order == 1) begin
    words = '{
        ctrl_word(1'b1, 10, 0, OLD_GLITCH),
        ctrl_word(1'b0, 10, 0, OLD_GLITCH),
        ctrl_word(1'b0, 10, m, glitch)
    };
    idle = '{0, 0, 0};
    cycles = '{0, 2, 4};
  end else begin
    words = '{
        ctrl_word(1'b1, 10, 0, OLD_GLITCH),
        ctrl_word(1'b0, 10, 0, OLD_GLITCH),
        ctrl_word(1'b1, 10, 0, OLD_GLITCH),
        ctrl_word(1'b0, 10, 0, OLD_GLITCH),
        ctrl_word(1'b0, 10, m, glitch)
    };
    idle = '{0, 10, 0, 2, 0};
    cycles = '{0, 12, 14, 18, 20};
  end

  // Drive the writes from the aligned edge
  align_helper(target);
  note("fields_after_disable", $sformatf(
       "%s: writing with the helper at %0.3f of its cycle", what, target));
  at_start = monitor.records.size();
  foreach (words[w]) begin
    repeat (idle[w]) @(posedge vif.clk);
    write_expect(ADDR_CTRL, words[w], 1'b0, $sformatf("%s: write %0d", what, w));
    taken.push_back(regs.completed_at);
  end

  // Check the completion cycles and the phase reached
  foreach (taken[w]) begin
    if (DmtdModel::magnitude(taken[w] - taken[0] - real'(cycles[w]) * period) > 0.01)
      error($sformatf(
            "%s: write %0d completed %0.2f cycles after the enable, expected %0d",
            what,
            w,
            (taken[w] - taken[0]) / period,
            cycles[w]
            ));
  end
  phase = helper_phase_at(taken[0]);
  if (DmtdModel::magnitude(DmtdModel::wrap_cycles(phase - target)) >= 1.0 / (n_helper + 1.0))
    error($sformatf("%s: helper at %0.4f of its cycle, aimed at %0.4f", what, phase, target));
  phases.push_back(phase);

  // Check that nothing crossed and read the registers
  #(helper_cycles(300));
  if (monitor.records.size() != at_start)
    error($sformatf("%s: %0d results while disabled", what, monitor.records.size() - at_start));
  if (vif.enabled) error($sformatf("%s: o_enabled high", what));
  read_expect(ADDR_CTRL, ctrl_word(1'b0, 10, m, glitch), {what, ": DMTD_CTRL"});
  read_expect(ADDR_STATUS, {16'd0, monitor.records[$].result.seq, 8'h03}, {what, ": DMTD_STATUS"});
  outcome = "writes in c";
  foreach (cycles[w]) if (w > 0) outcome = $sformatf("%s, c + %0d", outcome, cycles[w]);
  outcome = {outcome, " accepted, nothing crossed"};

  // Run on the new fields. GLITCH shows only in the latency from the reference beat, which moves
  // by the change of G because an edge is declared on the G-th high sample.
  if (run_new) begin
    int  first;
    int  count;
    real worst_latency;
    first = monitor.records.size();
    write_expect(ADDR_CTRL, ctrl_word(1'b1, 10, m, glitch), 1'b0, {what, ": enable on new fields"});
    count = m == 8 ? 260 : 2 * (1 << m) + 3;
    wait_results(count, real'(count) + 4.0);
    check_run({what, ": run on new fields"}, first, m);
    worst_latency = 0.0;
    for (int r = first; r < monitor.records.size(); r++) begin
      tts_dmtd_result_t result;
      real error_cycles;
      real moved;
      result = monitor.records[r].result;
      error_cycles = phase_error(monitor.records[r]) / resolution();
      if (DmtdModel::magnitude(error_cycles) >= 1.0)
        error($sformatf(
              "%s: result %0d of the new run has phase error %0.2f helper cycles",
              what,
              r - first,
              error_cycles
              ));
      moved = beat_latency(monitor.records[r].time_ns) - baseline;
      if (DmtdModel::magnitude(moved - real'(glitch - OLD_GLITCH)) > 1.2)
        error($sformatf(
              "%s: result %0d arrived %0.2f helper cycles from the GLITCH = %0d latency, expected %0d",
              what,
              r - first,
              moved,
              OLD_GLITCH,
              glitch - OLD_GLITCH
              ));
      if (DmtdModel::magnitude(moved) > DmtdModel::magnitude(worst_latency)) worst_latency = moved;
      if (r > first && (result.ref_period < 1023 || result.ref_period > 1025 ||
                        result.local_period < 1023 || result.local_period > 1025))
        error($sformatf(
              "%s: result %0d periods %0d and %0d",
              what,
              r - first,
              result.ref_period,
              result.local_period
              ));
      if (result.mismatch || result.local_range)
        error($sformatf("%s: result %0d has a flag", what, r - first));
    end

    // Disable and check that nothing crosses
    write_expect(ADDR_CTRL, ctrl_word(1'b0, 10, m, glitch), 1'b0, {what, ": disable"});
    at_disable = monitor.records.size();
    #(helper_cycles(300));
    if (monitor.records.size() != at_disable)
      error($sformatf("%s: %0d results after the disable", what, monitor.records.size() - at_disable
            ));
    outcome = $sformatf(
        "%s, then a run of %0d results on M = %0d, GLITCH = %0d, latency moved %0.2f helper cycles",
        outcome,
        at_disable - first,
        m,
        glitch,
        worst_latency
    );
  end
  note("fields_after_disable", $sformatf(
       "%s: helper at %0.3f of its cycle at the enable's core edge, %s", what, phase, outcome));
endtask

// New fields written right after a disable, at helper phases over a whole helper cycle
task test_fields_after_disable();
  int  first;
  real baseline;
  real lowest;
  real highest;
  start(10, 0.23, 0.0);

  // Measure the latency of a run on the old fields
  first = monitor.records.size();
  configure(10, 0, OLD_GLITCH);
  wait_results(8, 12.0);
  check_run("run on the old fields", first, 0);
  lowest   = 1.0e9;
  highest  = -1.0e9;
  baseline = 0.0;
  for (int r = first; r < monitor.records.size(); r++) begin
    real latency;
    latency = beat_latency(monitor.records[r].time_ns);
    baseline += latency;
    if (latency < lowest) lowest = latency;
    if (latency > highest) highest = latency;
  end
  baseline /= real'(monitor.records.size() - first);
  if (lowest < 0.0 || highest - lowest > 1.2)
    error($sformatf("latency on the old fields from %0.2f to %0.2f helper cycles", lowest, highest
          ));
  note("fields_after_disable", $sformatf(
       "run on GLITCH = %0d: %0d results, %0.2f to %0.2f helper cycles from the reference beat",
       OLD_GLITCH,
       monitor.records.size() - first,
       lowest,
       highest
       ));
  disable_unit();

  // Run both orders over a whole helper cycle
  for (int order = 1; order <= 2; order++) begin
    real phases[$];
    real largest_gap;
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      real target;
      target = (real'(round) + (order == 1 ? 0.5 : 0.25)) / real'(FIELD_ROUNDS);
      field_round(order, round, target, round % 5 == 0, baseline, phases);
    end

    // Check the spread of the phases
    phases.sort();
    largest_gap = phases[0] + 1.0 - phases[$];
    for (int i = 1; i < phases.size(); i++) begin
      if (phases[i] - phases[i-1] > largest_gap) largest_gap = phases[i] - phases[i-1];
    end
    if (phases.size() < 32 || largest_gap > 2.0 / real'(FIELD_ROUNDS))
      error($sformatf(
            "order %0d: %0d phases with a gap of %0.3f helper cycles",
            order,
            phases.size(),
            largest_gap
            ));
    note("fields_after_disable", $sformatf(
         "order %0d: %0d phases from %0.3f to %0.3f of a helper cycle, largest gap %0.3f",
         order,
         phases.size(),
         phases[0],
         phases[$],
         largest_gap
         ));
  end

  // Check that no disable or start counted as a loss
  read_expect(ADDR_LOST_COUNT, 0, "after every round");
  if (monitor.lost_events != 0 || monitor.mismatch_events != 0)
    error($sformatf("%0d lost and %0d mismatch events", monitor.lost_events, monitor.mismatch_events
          ));
endtask

localparam int RESTART_SWEEPS = 4;
localparam int RESTART_REACH = 16;
localparam int RESTART_GAPS = 3;

// Time of the first helper rise at or after a time
function real helper_rise_after(real at);
  real cycles;
  cycles = helper_clock.phase_at(at);
  return at + helper_cycles($ceil(cycles) - cycles);
endfunction

// Time of the helper rise that first samples a clock high after a low sample, at or after a time
function real beat_rise_after(DmtdClock clock, real at);
  real rise;
  rise = helper_rise_after(at);
  repeat (2 * int'(n_helper) + 2) begin
    if (fraction(clock.phase_at(rise)) < 0.5 &&
        fraction(clock.phase_at(rise - helper_cycles(1.0))) >= 0.5)
      return rise;
    rise += helper_cycles(1.0);
  end
  return -1.0;
endfunction

// Enable, disable and enable with GLITCH = 1 from a long disable, the first write completing
// a number of cycles from a local beat edge, with idle cycles between the writes
task restart_trial(int sweep, int gap, int offset, bit in_phase, ref real delay_ps,
                   output real lead_ps, output bit same_cycle, output int results, output bit failed);
  logic [31:0] lost_before;
  logic [31:0] value;
  bit refused;
  int lost_events;
  int first;
  real period;
  real beat_edge;
  real beat_core_edge;
  real aimed;
  real taken[3];
  real ref_edge;
  real slip_ps;
  real target_ps;
  real start_at;
  string what;
  string problems;
  period = local_clock.get_period();
  what = $sformatf("sweep %0d gap %0d offset %0d", sweep, gap, offset);
  problems = "";

  // Stay disabled, then draw a reference delay
  regs.read(ADDR_LOST_COUNT, lost_before, refused);
  #(helper_cycles(300));
  begin
    real drawn;
    drawn = 2.0 + 3.0 * rng.uniform();
    ref_clock.shift((drawn - delay_ps) / 1000.0);
    delay_ps = drawn;
  end

  // Move the helper so that its sample at the local beat edge follows the local edge by a drawn
  // lead. The lead steps by the slip of one helper cycle against the clock, so a lead above the
  // delay puts both beat edges in one helper cycle.
  slip_ps = (helper_cycles(1.0) - period) * 1000.0;
  start_at = $realtime + real'(RESTART_REACH + 8) * period;
  beat_edge = beat_rise_after(local_clock, start_at);
  lead_ps = fraction(local_clock.phase_at(beat_edge)) * period * 1000.0;
  if (in_phase) target_ps = delay_ps + (slip_ps - delay_ps) * rng.uniform();
  else target_ps = slip_ps * rng.uniform();
  helper_clock.shift((target_ps - lead_ps + (target_ps < lead_ps ? slip_ps : 0.0)) / 1000.0);

  // Find the next local beat edge and the core edge at or before it
  beat_edge = beat_rise_after(local_clock, start_at);
  ref_edge = beat_rise_after(ref_clock, beat_edge - helper_cycles(4.0));
  if (beat_edge < 0.0 || ref_edge < 0.0) begin
    error($sformatf("%s: no beat edge found", what));
    failed = 1;
    return;
  end
  beat_core_edge = beat_edge - fraction(local_clock.phase_at(beat_edge)) * period;
  lead_ps = (beat_edge - beat_core_edge) * 1000.0;
  if (DmtdModel::magnitude(lead_ps - target_ps) > 0.01)
    problems = {problems, $sformatf(
                "; helper placed %0.3f ps after the local edge, aimed at %0.3f ps", lead_ps, target_ps
                )};
  same_cycle = DmtdModel::magnitude(ref_edge - beat_edge) < 0.001;

  // Wait for the core edge two cycles before the first completion
  aimed = beat_core_edge + real'(offset) * period;
  while ($realtime < aimed - 2.5 * period) @(posedge vif.clk);
  #0.1;
  lost_events = monitor.lost_events;
  first = monitor.records.size();

  // Write enable, disable and enable with the same fields
  for (int w = 0; w < 3; w++) begin
    if (w > 0) repeat (gap) @(posedge vif.clk);
    write_expect(ADDR_CTRL, ctrl_word(w != 1, 10, 0, 1), 1'b0, $sformatf("%s: write %0d", what, w));
    taken[w] = regs.completed_at;
  end
  if (DmtdModel::magnitude(taken[0] - aimed) > 0.01)
    problems = {problems, $sformatf("; first write completed %0.2f cycles from its aim",
                                    (taken[0] - aimed) / period)};
  for (int w = 1; w < 3; w++)
    if (DmtdModel::magnitude(taken[w] - taken[0] - real'(w * (2 + gap)) * period) > 0.01)
      problems = {problems, $sformatf("; write %0d completed %0.2f cycles after the first", w,
                                      (taken[w] - taken[0]) / period)};

  // Give the new run two beats, then read the count and the status
  wait_beats(2.0);
  regs.read(ADDR_LOST_COUNT, value, refused);
  if (refused || value != lost_before)
    problems = {problems, $sformatf("; DMTD_LOST_COUNT %0d, was %0d", value, lost_before)};
  regs.read(ADDR_STATUS, value, refused);
  results = monitor.records.size() - first;
  if (results == 0) problems = {problems, "; no result within two beats"};
  if (refused || value[3:0] != 4'h0 ||
      (results > 0 && value[15:8] != monitor.records[$].result.seq))
    problems = {problems, $sformatf("; DMTD_STATUS 0x%08h", value)};
  if (monitor.lost_events != lost_events)
    problems = {problems, $sformatf("; REF_LOST interrupt in %0d cycles",
                                    monitor.lost_events - lost_events)};

  // Check that no result comes from before the last enable and that the results form one run
  for (int r = first; r < monitor.records.size(); r++) begin
    real sampled;
    real error_cycles;
    sampled = monitor.records[r].time_ns - helper_cycles(beat_latency(monitor.records[r].time_ns));
    if (sampled < taken[2] - helper_cycles(2.0))
      problems = {problems, $sformatf(
                  "; result %0d has its reference edge %0.1f cycles after the first write",
                  monitor.records[r].result.seq,
                  (sampled - taken[0]) / period
                  )};
    error_cycles = phase_error(monitor.records[r]) / resolution();
    if (DmtdModel::magnitude(error_cycles) >= 1.0)
      problems = {problems, $sformatf("; result %0d has phase error %0.2f helper cycles",
                                      monitor.records[r].result.seq, error_cycles)};
    if (monitor.records[r].result.mismatch || monitor.records[r].result.local_range)
      problems = {problems, $sformatf("; result %0d has a flag", monitor.records[r].result.seq)};
  end
  if (results > 0) begin
    dmtd_record_t run[$];
    string broken;
    slice(first, run);
    broken = DmtdModel::check_run(run, 0);
    if (broken != "") problems = {problems, "; ", broken};
  end

  // Stop the run
  write_expect(ADDR_CTRL, ctrl_word(1'b0, 10, 0, 1), 1'b0, {what, ": disable"});
  failed = problems != "";
  if (failed) begin
    if (same_cycle) what = {what, ", beats in one helper cycle"};
    error($sformatf("%s, helper %0.2f ps after the local edge, reference %0.2f ps late: %s", what,
                    lead_ps, delay_ps, problems.substr(2, problems.len() - 1)));
  end
endtask

// Enable, disable and enable back to back around a beat edge, at many helper phases
task test_restart_in_flight();
  real delay_ps;
  int trials;
  int failures;
  start(10, 0.0, 0.0);
  delay_ps = 0.0;
  write_expect(ADDR_CTRL, ctrl_word(1'b0, 10, 0, 1), 1'b0, "fields");
  k_now = 10;
  m_now = 0;
  glitch_now = 1;
  trials = 0;
  failures = 0;
  for (int sweep = 0; sweep < RESTART_SWEEPS; sweep++) begin
    for (int gap = 0; gap < RESTART_GAPS; gap++) begin
      real lowest;
      real highest;
      int same;
      int group_results;
      int group_failures;
      string placement;
      placement = "beats in one helper cycle";
      if (sweep == RESTART_SWEEPS - 1) placement = "any helper phase";
      lowest = 1.0e9;
      highest = -1.0e9;
      same = 0;
      group_results = 0;
      group_failures = 0;
      for (int offset = -RESTART_REACH; offset <= RESTART_REACH; offset++) begin
        real lead_ps;
        bit same_cycle;
        int results;
        bit failed;
        restart_trial(sweep, gap, offset, sweep < RESTART_SWEEPS - 1, delay_ps, lead_ps, same_cycle,
                      results, failed);
        if (lead_ps < lowest) lowest = lead_ps;
        if (lead_ps > highest) highest = lead_ps;
        same += same_cycle;
        group_results += results;
        group_failures += failed;
      end
      trials += 2 * RESTART_REACH + 1;
      failures += group_failures;
      note("restart_in_flight", $sformatf(
           "sweep %0d (%s), %0d idle cycles between writes: offsets %0d to %0d, helper %0.2f to %0.2f ps after the local edge, %0d with both beats in one helper cycle, %0d results, %0d trials failed",
           sweep,
           placement,
           gap,
           -RESTART_REACH,
           RESTART_REACH,
           lowest,
           highest,
           same,
           group_results,
           group_failures
           ));
    end
  end
  read_expect(ADDR_LOST_COUNT, 0, "after every trial");
  note("restart_in_flight", $sformatf("%0d trials, %0d failed", trials, failures));
endtask
