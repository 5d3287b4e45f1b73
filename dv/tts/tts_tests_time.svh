// Time of day, PPS and stamp tests, included in TtsTest

// Program the increment, rate and second length with the time set low in a second first,
// so that a shorter second never leaves the nanoseconds above it
task program_time(int increment_ns, bit [31:0] increment_frac, bit [31:0] rate, int second);
  set_time(48'(rng.range(1, 1000)), 30'd0);
  wait_cycles(4);
  fw.set(TOD_SECOND, 32'(second));
  fw.set(TOD_INCR_NS, 32'(increment_ns));
  fw.set(TOD_INCR_FRAC, increment_frac);
  fw.set(TOD_RATE, rate);
  wait_cycles(4);
endtask

// PPS over many short seconds, with residuals over the whole cycle (T3)
task test_pps_seconds();
  int counts[8];
  int saturated;
  int start_edges;
  int start_count;
  bit [31:0] value;
  bit [19:0] residual;
  bit [47:0] seconds;
  bring_up(0, 0);
  foreach (counts[i]) counts[i] = 0;
  saturated = 0;
  for (int phase = 0; phase < 4; phase++) begin
    int second;
    int width;
    int increment_ns;
    bit [31:0] rate;
    second = int'(rng.range(1000, 4000));
    increment_ns = int'(rng.range(7, 9));
    rate = 32'(rng.range(-50_000_000, 50_000_000));
    width = int'(rng.range(2, 40));
    if (phase == 2) width = second * 5 / 16;
    if (phase == 3) begin
      increment_ns = 15;
      rate = 32'h7FFF_FFFF;
    end
    program_time(increment_ns, phase == 3 ? 32'hF000_0000 : 32'(rng.next64()), rate, second);
    fw.set(PPS_WIDTH, 32'(width));
    fw.set(PPS_CTRL, 32'h1);
    start_edges = model.pps_rise_cycles.size();
    start_count = model.residuals.size();
    note($sformatf(
         "phase %0d: second %0d ns, increment %.4f ns, width %0d cycles",
         phase,
         second,
         model.addend_ns(),
         width
         ));

    // Sixty seconds, with the PPS registers read now and then
    for (int s = 0; s < 60; s += 4) begin
      wait_cycles(longint'(4.0 * real'(second) / model.addend_ns()));
      fw.read_pps(residual, seconds);
      fw.get(PPS_COUNT, value);
      fw.get(PPS_SKIPPED, value);
      fw.get(TOD_STATUS, value);
    end
    for (int i = start_count; i < model.residuals.size(); i++) begin
      if (model.residuals[i] == 20'hF_FFFF) saturated++;
      else if (phase != 3) counts[int'(8.0*real'(model.residuals[i])/65536.0/model.addend_ns())]++;
    end
    check(model.pps_rise_cycles.size() - start_edges >= (phase == 2 ? 18 : 55), $sformatf(
          "%0d edges in phase %0d", model.pps_rise_cycles.size() - start_edges, phase));
    fw.set(PPS_CTRL, 32'h0);
    wait_cycles(longint'(width) + 2);
  end
  foreach (counts[i]) check(counts[i] > 0, $sformatf("no residual in eighth %0d of the cycle", i));
  check(saturated > 0, "no saturated residual with an addend above 16 ns");
  figure($sformatf(
         "%0d edges, %0d skipped carries, residuals per eighth of a cycle %0d %0d %0d %0d %0d %0d %0d %0d, %0d saturated",
         model.pps_count,
         model.pps_skipped,
         counts[0],
         counts[1],
         counts[2],
         counts[3],
         counts[4],
         counts[5],
         counts[6],
         counts[7],
         saturated
         ));
endtask

// Write the shadow, then commit so that the commit completes k cycles after the one
// that puts the commit's own transition on the next carry
task commit_near_carry(tod_t shadow, bit [1:0] command, int k);
  longint target;
  bit error;
  fw.set(TOD_SHADOW_NS, 32'(shadow.ns));
  fw.set(TOD_SHADOW_SEC_LO, shadow.sec[31:0]);
  fw.set(TOD_SHADOW_SEC_HI, 32'(shadow.sec[47:32]));
  fw.set(TOD_SHADOW_FRAC, 32'(shadow.frac[31:16]));
  while (cycles_to_carry() < 24) wait_cycles(8);
  target = cycle + cycles_to_carry() - 2 + k;
  write_at(target, TOD_COMMIT, 32'(command), error);
  check(!error, $sformatf("commit %0d refused", command));
endtask

// Start a slew so that its first amount lands k cycles before the next carry
task slew_near_carry(longint offset, bit [31:0] rate, int k);
  bit [47:0] value;
  longint target;
  bit error;
  value = 48'(offset);
  fw.set(TOD_SLEW_LO, value[31:0]);
  fw.set(TOD_SLEW_HI, 32'(value[47:32]));
  fw.set(TOD_SLEW_RATE, rate);
  while (cycles_to_carry() < 24) wait_cycles(8);
  target = cycle + cycles_to_carry() - 2 - k;
  write_at(target, TOD_SLEW_COMMIT, 32'h1, error);
  check(!error, "slew start refused");
  while (model.slew_busy()) wait_cycles(4);
endtask

// Steps, sets and slews that meet a PPS pulse and a second boundary
task test_pps_step_slew();
  tod_t shadow;
  int   second;
  bit   error;
  bring_up(0, 0);
  second = 2000;
  program_time(8, 32'h1234_5678, 32'h0, second);
  fw.set(PPS_WIDTH, 32'd20);
  fw.set(PPS_CTRL, 32'h1);
  wait_cycles(300);

  // Steps forward by 100 ns and back by 100 ns around the boundary
  for (int k = -14; k <= 4; k++) begin
    shadow = '{sec: 0, ns: 30'd100, frac: 32'h0};
    commit_near_carry(shadow, 2'b10, k);
    wait_cycles(20);
    shadow = '{sec: 48'hFFFF_FFFF_FFFF, ns: 30'(second - 100), frac: 32'h8000_0000};
    commit_near_carry(shadow, 2'b10, k);
    wait_cycles(20);
  end

  // Sets just before and just after the boundary
  for (int k = -3; k <= 3; k++) begin
    shadow = '{sec: 48'(100 + k), ns: 30'(second - 20), frac: 32'h0};
    commit_near_carry(shadow, 2'b01, k);
    wait_cycles(10);
    shadow = '{sec: 48'(200 + k), ns: 30'd10, frac: 32'h0};
    commit_near_carry(shadow, 2'b01, k);
    wait_cycles(10);
  end

  // A step of half a second and an enable change while o_pps is high
  repeat (3) begin
    while (!model.pps) wait_cycles(1);
    wait_cycles(3);
    fw.commit_time('{sec: 0, ns: 30'(second / 2), frac: 32'h0}, 2'b10, error);
    wait_cycles(40);
    while (!model.pps) wait_cycles(1);
    wait_cycles(2);
    fw.set(PPS_CTRL, 32'h0);
    fw.set(PPS_CTRL, 32'h1);
    wait_cycles(40);
  end

  // Slews that advance and delay a carry
  for (int k = -2; k <= 6; k += 2) begin
    slew_near_carry(longint'(20) << 16, 32'h8000_0000, k);
    wait_cycles(20);
    slew_near_carry(-(longint'(20) << 16), 32'h8000_0000, k);
    wait_cycles(20);
  end

  // A step that moves back over the boundary while o_pps is still high counts a skipped carry
  repeat (2) begin
    while (!model.pps) wait_cycles(1);
    fw.commit_time('{sec: 48'hFFFF_FFFF_FFFF, ns: 30'(second - 64), frac: 32'h0}, 2'b10, error);
    wait_cycles(40);
  end
  check(model.pps_skipped > 0, "no skipped carry");
  figure($sformatf("%0d edges, %0d skipped carries", model.pps_count, model.pps_skipped));
endtask

// Turn on the DDMTD and the stamp sources, and wait for results
task stamps_setup(bit [31:0] sources);
  bit [7:0] seq;
  real phase;
  real delta;
  bit timed_out;
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  fw.set(TX_DELAY, 32'(rng.range(-6553600, 6553600)));
  fw.set(RX_DELAY, 32'(rng.range(-6553600, 6553600)));
  fw.set(TS_CTRL, 32'h0000_0100 | sources);
  fw.set(INT_ENABLE, 32'h1);
  fw.set_handler(1);
  repeat (3) begin
    next_result(seq, phase, delta, timed_out);
    if (timed_out) fail("no DDMTD result");
  end
endtask

// Transmit and receive stamps at random phases of syntonized clocks
task test_stamps();
  bit [7:0] seq;
  real phase;
  real delta;
  bit timed_out;
  longint edge_index;
  bring_up();
  osc.steered = 0;
  set_time(48'(rng.range(0, 1 << 30)), 30'(rng.range(999_000_000, 999_999_999)));
  fw.set(TOD_INCR_FRAC, 32'(rng.range(0, 100_000)));
  stamps_setup(32'h3);
  board.require_fine = 1;
  for (int block = 0; block < 10; block++) begin
    set_phase(rng.uniform() - 0.5);
    repeat (3) next_result(seq, phase, delta, timed_out);
    for (int i = 0; i < 20; i++) begin
      fork
        tx_mark();
        rx_mark(edge_index);
      join
      wait_cycles(rng.range(20, 120));
    end
  end
  wait_cycles(500);
  report_ps("receive stamp error", board.rx_errors);
  figure($sformatf(
         "%0d transmit and %0d receive stamps, %0d fine, %0d coarse",
         board.scored[0],
         board.scored[1],
         board.fine_count,
         board.coarse_count
         ));
endtask

// Receive stamps with the local clock 2 ppm off under the rate actuator (T4)
task test_stamps_rate();
  longint edge_index;
  int counts[16];
  real phase_start;
  real start_time;
  bit error;
  needs_probe = 1;
  bring_up();
  osc.steered = 0;
  osc.offset  = 2.0e-6;
  set_time(48'd1000, 30'd0);
  stamps_setup(32'h3);

  // Proportional gain of 1, so the rate is the error that firmware writes
  configure_servo(2, 1, 1, 0, 0, 0, 0, 0, 8, 8, 0);
  fw.set(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
  servo_control(1);
  fw.firmware_error(-64'sd68719, error);
  if (error) fail("firmware error refused");
  wait_cycles(200);
  board.require_fine = 1;
  foreach (counts[i]) counts[i] = 0;
  phase_start = true_phase();
  start_time  = $realtime;
  note($sformatf("true phase at the start %.3f cycle", phase_start));
  while ($realtime - begin_time < 4.6e6) begin
    fork
      rx_mark(edge_index);
      if (rng.below(4) == 0) tx_mark();
    join
    counts[int'(16.0*(true_phase()+0.5))%16]++;
    wait_cycles(rng.range(100, 400));
  end
  wait_cycles(500);
  foreach (counts[i])
    check(counts[i] > 0, $sformatf("no receive mark in sixteenth %0d of the cycle", i));
  report_ps("receive stamp error at 2 ppm", board.rx_errors);
  figure($sformatf(
         "%0d transmit and %0d receive stamps, %0d fine, %0d coarse, phase moved %.3f cycles",
         board.scored[0],
         board.scored[1],
         board.fine_count,
         board.coarse_count,
         osc.offset * ($realtime - start_time) / osc.nominal
         ));
endtask

// Pulse stamps at random arrival phases with corrections and delays (T5)
task test_pulse_stamps();
  bit [31:0] value;
  bring_up(0, 0);
  fw.set(PULSE_DELAY, 32'(rng.range(-3276800, 3276800)));
  fw.set(TS_CTRL, 32'h0000_0104);
  fw.set(INT_ENABLE, 32'h1);
  fw.set_handler(1);
  for (int i = 0; i < 300; i++) begin
    if (i == 150) begin
      fw.set(TOD_INCR_NS, 32'd7);
      fw.set(TOD_INCR_FRAC, 32'h8000_0000);
    end
    if (rng.below(2) == 0) fw.set(PULSE_CORR, 32'(rng.range(-1310720, 1310720)));
    pulse_at($realtime + 100.0 + 400.0 * rng.uniform(), 30.0 + 100.0 * rng.uniform());
    wait_ns(30.0);

    // The correction is used by one pulse only
    if (i % 10 == 0) begin
      wait_cycles(30);
      fw.get(PULSE_CORR, value);
      check(value == 0, $sformatf("PULSE_CORR 0x%08h after a pulse used it", value));
    end
  end
  wait_cycles(200);
  report_ps("pulse stamp error", board.pulse_errors);
  figure($sformatf("%0d pulse stamps within a quarter cycle of true time", board.scored[2]));
endtask

// The pulse loop on short seconds, with the receiver's residual as the correction (T5)
task test_pulse_loop();
  real second;
  real receiver_period;
  real receiver_phase;
  real first_boundary;
  real errors_ns[$];
  bit reached;
  real elapsed;
  needs_probe = 1;
  bring_up(0, 0);
  second = 19997.0;
  osc.offset = 3.0e-6;
  program_time(8, 32'h0, 32'h0, int'(second));
  set_time(48'd10, 30'(rng.range(0, 19000)));
  fw.set(TS_CTRL, 32'h0000_0104);
  fw.set(INT_ENABLE, 32'h1);
  fw.set_handler(1);
  configure_servo(1, 0, 3, 1, 5000, 0, 196608, 655360, 8, 4, 4);
  fw.set(SERVO_STEP_THRESHOLD, 32'd6553600);
  fw.set(SERVO_PULSE_TIMEOUT, 32'(int'(1.5 * second / 8.0)));
  servo_control(1, 0, 1);

  // A receiver clock near 81.84 MHz places each pulse on its first edge after the true second
  receiver_period = 1.0e3 / (81.84 * (1.0 + 1.7e-6));
  receiver_phase  = rng.uniform() * receiver_period;
  first_boundary  = $realtime + 2000.0;
  for (int k = 0; k < 400; k++) begin
    real boundary;
    real arrival;
    real residual;
    boundary = first_boundary + real'(k) * second;
    arrival = receiver_phase +
        $ceil((boundary - receiver_phase) / receiver_period) * receiver_period;
    residual = arrival - boundary;
    wait_ns(boundary - 3000.0 - $realtime);
    fw.set(PULSE_CORR, 32'(-longint'(residual * 65536.0 + 0.5)));
    probe_at(boundary);
    pulse_at(arrival, 1000.0);
    if (k >= 200) begin
      wait_ns(100.0);
      errors_ns.push_back(second_error(probe_results[$], second));
    end
  end
  wait_state(4'b0100, 1000.0, reached, elapsed);
  check(reached, "pulse loop not locked at the end");
  report_ps("local time at the true second", errors_ns);
  begin
    real mean;
    real rms;
    real worst;
    statistics(errors_ns, mean, rms, worst);
    check(mean < 1.0 && mean > -1.0, $sformatf("pulse loop mean time error %.3f ns", mean));
  end
  report_ps("pulse stamp error", board.pulse_errors);
endtask

// Distance of a local time from the nearest second boundary, in ns
function real second_error(local_time_t t, real second);
  return t.ns < second / 2.0 ? t.ns : t.ns - second;
endfunction

// Coarse receive stamps: the DDMTD disabled, no result yet, a stale result, a lost beat, and a
// phase change per beat beyond N/16
task test_stamps_coarse();
  longint edge_index;
  int fine_before;
  int coarse_before;
  real offsets_ppm[$];
  offsets_ppm = '{5.0, 20.0, 40.0, 60.0, 90.0, 120.0, 150.0, -40.0, -90.0};
  bring_up();
  osc.steered = 0;
  fw.set(RX_DELAY, 32'(rng.range(-655360, 655360)));
  fw.set(TS_CTRL, 32'h0000_0102);
  fw.set(INT_ENABLE, 32'h1);
  fw.set_handler(1);

  // Disabled, then enabled with the helper clock stopped, so no result arrives
  board.require_coarse = 1;
  coarse_marks(20);
  helper.stop();
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  coarse_marks(20);

  // Results, then a stale one: the helper clock stops, so no result comes for more than 2N cycles
  board.require_coarse = 0;
  helper.start();
  wait_cycles(5000);
  board.require_fine = 1;
  coarse_marks(10);
  board.require_fine = 0;
  helper.stop();
  wait_cycles(2 * 1024 + 1200);
  board.require_coarse = 1;
  coarse_marks(10);
  board.require_coarse = 0;
  helper.start();
  wait_cycles(5000);

  // The lost flag, held up by the helper reset
  @(posedge vif.clk_dmtd);
  #0.1;
  vif.dmtd_rst_n = 0;
  wait_cycles(20);
  board.require_coarse = 1;
  coarse_marks(10);
  board.require_coarse = 0;
  @(posedge vif.clk_dmtd);
  #0.1;
  vif.dmtd_rst_n = 1;
  wait_cycles(6000);

  // The fine flag needs the phase change per beat d = ref_period - local_period within N/16,
  // which at N = 2^10 allows a local offset up to 61 ppm. Marks are fine at 40 ppm and below,
  // coarse at 90 ppm and above, and either near the limit.
  foreach (offsets_ppm[i]) begin
    osc.offset = offsets_ppm[i] * 1.0e-6;
    wait_cycles(6000);
    fine_before = board.fine_count;
    coarse_before = board.coarse_count;
    board.require_fine = offsets_ppm[i] <= 40.0 && offsets_ppm[i] >= -40.0;
    board.require_coarse = offsets_ppm[i] >= 90.0 || offsets_ppm[i] <= -90.0;
    coarse_marks(20);
    board.require_fine   = 0;
    board.require_coarse = 0;
    figure($sformatf(
           "at %.0f ppm: %0d fine and %0d coarse receive stamps",
           offsets_ppm[i],
           board.fine_count - fine_before,
           board.coarse_count - coarse_before
           ));
  end
  wait_cycles(300);
  report_ps("fine receive stamp error", board.rx_errors);
  report_ps("coarse receive stamp error", board.rx_coarse_errors);
  figure($sformatf("%0d fine and %0d coarse receive stamps", board.fine_count, board.coarse_count));
endtask

// Receive marks a random number of cycles apart
task coarse_marks(int count);
  longint edge_index;
  repeat (count) begin
    rx_mark(edge_index);
    wait_cycles(rng.range(30, 200));
  end
  wait_cycles(100);
endtask
