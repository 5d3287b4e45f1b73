// DDMTD and DDMTD servo tests, included in TtsTest

// Servo gains for the DDMTD source at N = 2^k, with the oscillator gain of the bench
task dmtd_servo_setup(int k, int average_shift);
  if (k >= 14) configure_servo(0, 0, 3, 0, 6100, 0, 400, 3000, 8, 4, average_shift);
  else configure_servo(0, 0, 45, 0, 32767, 0, 400, 3000, 8, 4, average_shift);
  fw.set(SERVO_DMTD_TIMEOUT, 32'(4 << k));
endtask

function int glitch_for(int k);
  return k >= 14 ? 64 : DEFAULT_GLITCH;
endfunction

// Phase sweep over a whole cycle with syntonized clocks, through the wrap and the sampling edges
task test_dmtd_sweep();
  real points[$];
  real errors_ns[$];
  real truth;
  bit [7:0] seq;
  real phase;
  real delta;
  bit timed_out;
  longint edge_index;
  bit [31:0] value;
  bring_up();
  osc.steered = 0;
  for (int i = 0; i < 32; i++) points.push_back(-0.5 + real'(i) / 32.0 + 0.0103);
  points = {points, 0.0, 0.0005, -0.0005, 0.002, -0.002, 0.4995, 0.498, -0.5, -0.4995, -0.498};
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  fw.set(RX_DELAY, 32'(rng.range(-655360, 655360)));
  fw.set(TS_CTRL, 32'h0000_0102);
  fw.set(INT_ENABLE, 32'h1);
  fw.set_handler(1);
  foreach (points[i]) begin
    set_phase(points[i]);
    repeat (2) next_result(seq, phase, delta, timed_out);
    truth = true_phase();
    for (int r = 0; r < 3; r++) begin
      next_result(seq, phase, delta, timed_out);
      if (timed_out) begin
        fail("no DDMTD result");
        return;
      end
      errors_ns.push_back(wrap_cycle(phase - truth) * osc.nominal);
    end
    board.require_fine = 1;
    repeat (2) begin
      rx_mark(edge_index);
      wait_cycles(rng.range(50, 200));
    end
  end
  fw.get(DMTD_REF_PERIOD, value);
  check(value == 1024, $sformatf("reference beat period %0d at N = 1024", value));
  fw.get(DMTD_LOCAL_PERIOD, value);
  check(value == 1024, $sformatf("local beat period %0d with syntonized clocks", value));
  wait_cycles(300);
  begin
    real mean;
    real rms;
    real worst;
    real spread[$];
    statistics(errors_ns, mean, rms, worst);
    foreach (errors_ns[i]) spread.push_back(errors_ns[i] - mean);
    report_ps("DDMTD phase error", errors_ns);
    report_ps("DDMTD phase error about its mean", spread);
    statistics(spread, mean, rms, worst);
    check(worst <= 0.050, $sformatf("phase error %.1f ps from the mean", worst * 1000.0));
  end
  check(errors_ns.size() == 3 * points.size(), "missing results");
  report_ps("receive stamp error in the sweep", board.rx_errors);
endtask

// Pull-in from a frequency offset to LOCKED, with no mismatch flag (T1)
task test_pull_in(int k, real offset_ppm, real limit_ms);
  bit [31:0] value;
  bit [31:0] state;
  real start;
  real locked_at;
  bit mismatch_seen;
  bit range_seen;
  bit hold_seen;
  bring_up();
  osc.offset = offset_ppm * 1.0e-6;
  set_helper_ratio(k);
  fw.set(INT_ENABLE, 32'h3FFF);
  fw.set_handler(1);
  enable_dmtd(k, 0, glitch_for(k));
  dmtd_servo_setup(k, 4);
  wait_cycles(longint'(3) << k);
  fw.get(DMTD_LOCAL_PERIOD, value);
  figure($sformatf(
         "N = %0d, start offset %.1f ppm, local beat period %0d helper cycles",
         1 << k,
         offset_ppm,
         value
         ));
  servo_control(1);
  start = $realtime;
  locked_at = -1.0;

  // The first update aligns the target, so its error is 0
  do begin
    wait_cycles(64);
    fw.get(SERVO_UPDATES, value);
  end while (value == 0 && $realtime - start < 1.0e6);
  fw.get(SERVO_ERROR, value);
  check(value == 0, $sformatf("error %0d in the first update after the start", $signed(value)));
  mismatch_seen = 0;
  range_seen = 0;
  hold_seen = 0;

  // Poll the flags and the state about eight times per beat
  while ($realtime - start < limit_ms * 1.0e6) begin
    fw.get(DMTD_STATUS, value);
    mismatch_seen |= value[2];
    range_seen |= value[3];
    fw.get(SERVO_STATE, state);
    hold_seen |= state[1:0] == 2'd3;
    if (state[1:0] == 2'd2) begin
      locked_at = $realtime;
      break;
    end
    wait_cycles(longint'(1) << (k - 3));
  end
  check(locked_at > 0.0, $sformatf("not locked within %.0f ms", limit_ms));
  check(!mismatch_seen && fw.irq_count[IRQ_HELPER_MISMATCH] == 0,
        "helper-ratio mismatch flag during pull-in");
  check(!hold_seen && fw.irq_count[IRQ_HOLD_ENTERED] == 0, "holdover during pull-in");
  if (locked_at > 0.0)
    figure($sformatf(
           "locked %.3f ms after the start at N = %0d from %.1f ppm, oscillator now %.4f ppm, o_dco_word %0d",
           (locked_at - start) / 1.0e6,
           1 << k,
           offset_ppm,
           osc.frequency_offset() * 1.0e6,
           vif.dco_word
           ));
  figure($sformatf("LOCAL_RANGE seen %b", range_seen));
endtask

// Reference beat periods near and far from N flag the mismatch only beyond N/16 (T1)
task test_helper_mismatch();
  int periods[4];
  bit expected[4];
  bit [31:0] value;
  bring_up();
  osc.steered = 0;
  fw.set(INT_ENABLE, 32'h3FFF);
  fw.set_handler(1);
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  periods  = '{1024 + 32, 1024 + 96, 512, 1024};
  expected = '{0, 1, 1, 0};
  wait_cycles(5000);
  for (int i = 0; i < 4; i++) begin
    int earlier;
    earlier = fw.irq_count[IRQ_HELPER_MISMATCH];
    helper.period = NOMINAL_PERIOD_NS * real'(periods[i] + 1) / real'(periods[i]);
    wait_cycles(6 * 1100);
    fw.get(DMTD_STATUS, value);
    check(value[2] == expected[i], $sformatf(
          "MISMATCH %b with a reference beat period of %0d", value[2], periods[i]));

    fw.get(DMTD_REF_PERIOD, value);
    check(value >= periods[i] - 2 && value <= periods[i] + 2, $sformatf(
          "DMTD_REF_PERIOD %0d for a period of %0d", value, periods[i]));
    if (expected[i] && i == 1)
      check(fw.irq_count[IRQ_HELPER_MISMATCH] > earlier, "no HELPER_MISMATCH interrupt");

    // The local beat has the same period here, so LOCAL_RANGE is set only below N - N/4
    fw.get(DMTD_STATUS, value);
    check(value[3] == (periods[i] < 768), $sformatf(
          "LOCAL_RANGE %b with a local beat period of %0d", value[3], periods[i]));
    fw.get(DMTD_REF_PERIOD, value);
    figure($sformatf(
           "reference beat period %0d: MISMATCH %b, DMTD_REF_PERIOD %0d",
           periods[i],
           expected[i],
           value
           ));
  end
endtask

// Locked phase error against the true phase, at a setpoint of 0 and after a slewed move to 1/4 cycle
task test_locked_phase();
  bit  reached;
  real elapsed;
  real errors_ns[$];
  real mean;
  real rms;
  real worst;
  bring_up();
  osc.offset = 1.0e-6;
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  dmtd_servo_setup(DEFAULT_K, 4);
  servo_control(1);
  wait_state(4'b0100, 20.0e6, reached, elapsed);
  check(reached, "not locked");
  for (int part = 0; part < 2; part++) begin
    real target;
    target = part == 0 ? 0.0 : 0.25;
    if (part == 1) begin
      fw.set(SERVO_SETPOINT_SLEW, 32'd256);
      fw.set(SERVO_SETPOINT, 32'h0000_4000);
      wait_cycles(100 * 1025);
    end else wait_cycles(60 * 1025);
    errors_ns.delete();
    repeat (150) begin
      wait_cycles(1025);
      errors_ns.push_back(wrap_cycle(true_phase() - target) * osc.nominal);
    end
    report_ps($sformatf("locked phase error at setpoint %.2f cycle", target), errors_ns);
    statistics(errors_ns, mean, rms, worst);
    check(rms <= 0.030 && worst <= 0.150, $sformatf(
          "locked phase error RMS %.1f ps, worst %.1f ps at setpoint %.2f",
          rms * 1000.0,
          worst * 1000.0,
          target
          ));
  end
endtask

// Wait for a servo state, counting the DDMTD results that arrive with the flags clear
task results_until_state(bit [3:0] states, int limit, output int good_results, output bit reached);
  bit [7:0] seq;
  real phase;
  real delta;
  bit timed_out;
  bit [31:0] value;
  good_results = 0;
  reached = 0;
  for (int i = 0; i < limit; i++) begin
    next_result(seq, phase, delta, timed_out, 20000);
    fw.get(DMTD_STATUS, value);
    if (!timed_out && value[2:0] == 0) good_results++;

    // Read the state after the update's 19-cycle latency, so that each result counts once
    wait_cycles(24);
    fw.get(SERVO_STATE, value);
    if (states[value[1:0]]) begin
      reached = 1;
      return;
    end
  end
endtask

// Check the held output: with AVERAGE 0 it is the last output taken while LOCKED
task check_held(string cause, bit [23:0] held_word);
  bit [31:0] value;
  check(vif.dco_word === held_word, $sformatf(
        "%s: o_dco_word %0d in holdover, last locked output %0d",
        cause,
        $signed(
            vif.dco_word
        ),
        $signed(
            held_word
        )
        ));
  fw.get(SERVO_OUT, value);
  check(value == 32'(TtsModel::sign_extend(longint'(held_word), 24)), $sformatf(
        "%s: SERVO_OUT %0d in holdover", cause, $signed(value)));
  fw.get(SERVO_AVERAGE, value);
  check(value == 32'(TtsModel::sign_extend(longint'(held_word), 24)), $sformatf(
        "%s: SERVO_AVERAGE %0d in holdover", cause, $signed(value)));
endtask

typedef struct {
  longint   cycle;
  bit [1:0] state;
} state_read_t;

state_read_t state_log[$];

// Servo state read last at or before a cycle, LOCKED before the first read
function bit [1:0] state_before(longint at);
  bit [1:0] state;
  state = 2'd2;
  foreach (state_log[i]) if (state_log[i].cycle <= at) state = state_log[i].state;
  return state;
endfunction

// Holdover in the DDMTD mode: lost reference, mismatch, result timeout and the command
task test_hold_dmtd();
  bit reached;
  real elapsed;
  bit [31:0] value;
  int good;
  bit [23:0] held;
  int first_event;
  longint holdover_cycle;
  bring_up();
  osc.offset = 1.0e-6;
  fw.set(INT_ENABLE, 32'h3FFF);
  fw.set_handler(1);
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  dmtd_servo_setup(DEFAULT_K, 0);
  fw.set(SERVO_DMTD_TIMEOUT, 32'd3000);
  fw.set(SERVO_PULSE_TIMEOUT, 32'd1000);
  fw.set(SERVO_FW_TIMEOUT, 32'd1000);
  servo_control(1);
  wait_state(4'b0100, 20.0e6, reached, elapsed);
  check(reached, "not locked");
  wait_cycles(3000);

  // Faults of the pulse and firmware sources show and change nothing
  fw.get(SERVO_STATE, value);
  check(value[1:0] == 2'd2 && value[9] && value[10] && !value[8], $sformatf(
        "SERVO_STATE 0x%04h with the pulse and firmware sources silent", value));
  for (int cause = 0; cause < 4; cause++) begin
    string name;
    int entered;
    int left;
    name = cause == 0 ? "lost reference" : cause == 1 ? "mismatch" : cause == 2 ? "result timeout" : "hold command";
    entered = fw.irq_count[IRQ_HOLD_ENTERED];
    left = fw.irq_count[IRQ_HOLD_LEFT];

    // Take the fault while locked, reading SERVO_STATE every few cycles until HOLDOVER, so that each
    // update's output can be told by the state it started in. With AVERAGE 0 the held output is
    // the output of the last update that started in LOCKED, which may be one that the fault
    // disturbed before its flag came up.
    results_until_state(4'b0100, 50, good, reached);
    first_event = dco_events.size();
    held = dco_events.size() > 0 ? dco_events[$].word : vif.dco_word;
    state_log.delete();
    case (cause)
      0: ref_clock.stop();
      1: helper.period = NOMINAL_PERIOD_NS * 1121.0 / 1120.0;
      2: helper.stop();
      default: servo_control(1, 1);
    endcase
    holdover_cycle = -1;
    repeat (2500) begin
      fw.get(SERVO_STATE, value);
      state_log.push_back('{cycle, value[1:0]});
      if (value[1:0] == 2'd3) begin
        holdover_cycle = cycle;
        break;
      end
      wait_cycles(8);
    end
    check(holdover_cycle >= 0, $sformatf("%s: no holdover", name));
    for (int i = first_event; i < dco_events.size(); i++) begin
      if (dco_events[i].cycle >= holdover_cycle - 16) break;
      if (state_before(dco_events[i].cycle - 20) == 2'd2) held = dco_events[i].word;
    end
    wait_cycles(2000);
    check_held(name, held);
    fw.get(SERVO_STATE, value);
    check(cause == 3 || value[8], $sformatf("%s: SERVO_STATE 0x%04h without DMTD_FAULT", name, value
          ));

    // Clear the fault and count the good results up to TRACK
    case (cause)
      0: ref_clock.start();
      1: helper.period = helper_period(DEFAULT_K);
      2: helper.start();
      default: servo_control(1, 0);
    endcase
    results_until_state(4'b0110, 40, good, reached);
    check(reached, $sformatf("%s: holdover not left", name));
    check(good == 4, $sformatf("%s: holdover left after %0d good results, RESUME is 4", name, good
          ));
    figure($sformatf("%s: holdover left after %0d results (RESUME is 4)", name, good));
    wait_cycles(100);
    check(fw.irq_count[IRQ_HOLD_ENTERED] == entered + 1 && fw.irq_count[IRQ_HOLD_LEFT] == left + 1,
          $sformatf(
          "%s: HOLD_ENTERED %0d and HOLD_LEFT %0d interrupts",
          name,
          fw.irq_count[IRQ_HOLD_ENTERED] - entered,
          fw.irq_count[IRQ_HOLD_LEFT] - left
          ));
    wait_state(4'b0100, 20.0e6, reached, elapsed);
    check(reached, $sformatf("%s: not locked again", name));
  end
endtask

// Every result of a free-running clock 20 ppm off: delta, the unwrapped phase and its average,
// without averaging and then over windows of 8
task test_dmtd_average();
  bring_up();
  osc.steered = 0;
  osc.offset  = 20.0e-6;
  average_run(0, 80);
  average_run(3, 120);
endtask

// Enable the DDMTD with windows of 2^m results after a stop, so that the first result of the run
// has a number other than the one DMTD_STATUS shows, and read every result of the run
task average_run(int m, int count);
  bit [31:0] status;
  bit [31:0] value;
  bit [7:0] last_seq;
  longint phase;
  longint previous_phase;
  longint delta;
  longint unwrapped;
  longint window[$];
  longint average;
  longint last_average;
  int results;
  int averages;
  int wraps;
  longint last_result_cycle;
  real drift;
  real lag;
  drift = osc.offset * real'((1 << DEFAULT_K) + 1);
  results = 0;
  averages = 0;
  wraps = 0;
  last_average = 0;
  enable_dmtd(DEFAULT_K, m, DEFAULT_GLITCH);
  wait_cycles(4000);
  disable_dmtd();
  wait_cycles(100);
  fw.get(DMTD_STATUS, status);
  last_seq = status[15:8];
  enable_dmtd(DEFAULT_K, m, DEFAULT_GLITCH);
  last_result_cycle = cycle;

  while (results < count) begin
    wait_cycles(16);
    if (cycle - last_result_cycle > 4000) begin
      fail($sformatf("M = %0d: no DDMTD result for 4000 cycles after %0d results", 1 << m, results
           ));
      break;
    end
    fw.get(DMTD_STATUS, status);
    if (status[15:8] == last_seq) continue;
    last_result_cycle = cycle;
    check(results == 0 || status[15:8] == last_seq + 1, $sformatf(
          "result %0d after %0d", status[15:8], last_seq));
    last_seq = status[15:8];
    fw.get(DMTD_PHASE, value);
    phase = TtsModel::sign_extend(longint'(value[15:0]), 16);
    fw.get(DMTD_DELTA, value);
    delta = TtsModel::sign_extend(longint'(value), 32);
    fw.read_average(average);

    // Delta is the wrapped change of phase, and the running phase adds it up from the first result
    if (results == 0) begin
      check(delta == 0, $sformatf("delta %0d on the first result", delta));
      unwrapped = phase;
    end else begin
      longint change;
      change = phase - previous_phase;
      if (change >= 32768) change -= 65536;
      if (change < -32768) change += 65536;
      check(delta == change, $sformatf(
            "delta %0d for phases %0d then %0d", delta, previous_phase, phase));
      if (phase - previous_phase > 32768 || phase - previous_phase < -32768) wraps++;
      unwrapped += delta;
    end
    // The result is up to a beat old, so it lags the true phase by up to a beat's drift
    lag = wrap_cycle(true_phase() - real'(phase) / 65536.0);
    check(lag > -0.01 && lag < 1.2 * drift + 0.01, $sformatf(
          "phase %0d lags the true phase %.4f by %.4f cycle, a beat drifts %.4f",
          phase,
          true_phase(),
          lag,
          drift
          ));
    previous_phase = phase;
    window.push_back(unwrapped);
    results++;

    // A window closes every 2^m results from the first of the run, and its average is the sum of
    // the running phases in 2^-16 cycle shifted right by m
    if (results % (1 << m) == 0) begin
      longint sum;
      sum = 0;
      foreach (window[i]) sum += window[i];
      check(average == (sum >>> m), $sformatf(
            "M = %0d: average %0d after result %0d, the window gives %0d",
            1 << m,
            average,
            results,
            sum >>> m
            ));
      window.delete();
      averages++;
    end else if (results > (1 << m))
      check(average == last_average, $sformatf("average changed to %0d inside a window", average));
    last_average = average;
  end
  check(wraps >= 1, $sformatf("M = %0d: the phase wrapped %0d times", 1 << m, wraps));
  figure($sformatf("M = %0d: %0d results, %0d averages, %0d wraps", 1 << m, results, averages, wraps
         ));
  disable_dmtd();
endtask
