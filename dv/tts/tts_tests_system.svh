// Two-way transfer, holdover and reset tests, included in TtsTest

// A stamp or a master time in 2^-16 ns since second 0 of a 10^9 ns second
function longint stamp_units(stamp_t stamp);
  return (longint'(stamp.sec) * 1_000_000_000 + longint'(stamp.ns)) * 65536 + longint'(stamp.frac);
endfunction

function longint master_units(local_time_t t);
  return t.sec * 1_000_000_000 * 65536 + longint'($floor(t.ns * 65536.0 + 0.5));
endfunction

// Wait until a stamp of a source and sequence number has been popped
task wait_stamp(bit [1:0] source, bit [7:0] seq, output stamp_t stamp, output bit found);
  found = 0;
  repeat (200) begin
    if (board.received[source].exists(seq)) begin
      stamp = board.received[source][seq];
      board.received[source].delete(seq);
      found = 1;
      return;
    end
    wait_cycles(10);
  end
endtask

// Firmware exchanges marks with the master over an asymmetric link, steps and steers
task test_two_way();
  local_time_t t1;
  local_time_t t4;
  stamp_t t2;
  stamp_t t3;
  longint edge_index;
  longint offset;
  longint delay;
  longint asymmetry;
  bit found;
  bit error;
  int steps_seen;
  real delays_ns[$];
  real offsets_ns[$];
  needs_probe = 1;
  bring_up();
  osc.steered = 0;
  osc.offset = 2.0e-6;
  master = new(this, 1234.567, 987.654, 64'd1234, 999_990_000.0);
  asymmetry = longint'((master.delay_to_slave - master.delay_to_master) * 65536.0);
  set_time(48'd1234, 30'd600_000_000);
  stamps_setup(32'h3);
  fw.set(TX_DELAY, 32'h0);
  fw.set(RX_DELAY, 32'h0);
  fw.set(INT_ENABLE, 32'h1001);
  configure_servo(2, 1, 6, 0, 26214, 0, 32768, 327680, 8, 4, 4);
  fw.set(SERVO_STEP_THRESHOLD, 32'd6553600);
  fw.set(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
  servo_control(1, 0, 1);
  steps_seen = 0;
  for (int n = 0; n < 140; n++) begin
    real exchange_start;
    exchange_start = $realtime;
    if (n == 120) master.track = 1;

    // Sync from the master, then a delay request from the core
    master.send(t1, edge_index);
    wait_cycles(100);
    tx_mark();
    t4 = master.receive(departures[$].start);
    wait_cycles(4);
    wait_stamp(2'd1, 8'(rx_seq_of_edge[edge_index]), t2, found);
    if (!found) begin
      fail($sformatf("exchange %0d: no receive stamp", n));
      break;
    end
    wait_stamp(2'd0, 8'(model.tx_seq - 1), t3, found);
    if (!found) begin
      fail($sformatf("exchange %0d: no transmit stamp", n));
      break;
    end

    // Offset and mean path delay, with the known asymmetry taken out
    offset = ((stamp_units(t2) - master_units(t1)) - (master_units(t4) - stamp_units(t3)) -
              asymmetry) / 2;
    delay = ((stamp_units(t2) - master_units(t1)) + (master_units(t4) - stamp_units(t3))) / 2;

    // Drop the exchange that a step overtook
    if (fw.irq_count[IRQ_SERVO_STEP] != steps_seen) begin
      steps_seen = fw.irq_count[IRQ_SERVO_STEP];
      note($sformatf("exchange %0d: step seen, exchange dropped", n));
    end else begin
      fw.firmware_error(-offset, error);
      if (error) fail("firmware error refused");
    end
    if (n >= 120) begin
      offsets_ns.push_back(real'(offset) / 65536.0);
      delays_ns.push_back(
          real'(delay) / 65536.0 - (master.delay_to_slave + master.delay_to_master) / 2.0);
    end
    if (n % 20 == 0)
      note($sformatf(
           "exchange %0d: offset %.3f ns, mean path delay %.3f ns",
           n,
           real'(offset) / 65536.0,
           real'(delay) / 65536.0
           ));
    wait_ns(exchange_start + 25000.0 - $realtime);
  end
  master.track = 0;
  check(steps_seen == 1, $sformatf("%0d steps", steps_seen));
  report_ps("core time minus master time after convergence", master.errors);
  report_ps("firmware offset estimate after convergence", offsets_ns);
  report_ps("mean path delay estimate minus the true mean", delays_ns);
  foreach (master.errors[i])
    if (master.errors[i] > 1.0 || master.errors[i] < -1.0) begin
      fail($sformatf("core time %.3f ns from the master's after convergence", master.errors[i]));
      break;
    end
  check(master.errors.size() > 0, "no time compared after convergence");
endtask

// Check the servo registers and the DCO word against the servo model
task check_servo(string when);
  bit [31:0] value;
  fw.get(SERVO_STATE, value);
  check(value[1:0] == servo.state, $sformatf(
        "%s: state %0d, model %0d", when, value[1:0], servo.state));
  fw.get(SERVO_OUT, value);
  check(value == 32'(servo.out), $sformatf(
        "%s: SERVO_OUT %0d, model %0d", when, $signed(value), servo.out));
  fw.get(SERVO_INTEG, value);
  check(value == 32'(servo.integ >>> 16), $sformatf(
        "%s: SERVO_INTEG %0d, model %0d", when, $signed(value), servo.integ >>> 16));
  fw.get(SERVO_AVERAGE, value);
  check(value == 32'(servo.average >>> 16), $sformatf(
        "%s: SERVO_AVERAGE %0d, model %0d", when, $signed(value), servo.average >>> 16));
  check(vif.dco_word === servo.dco_word(), $sformatf(
        "%s: o_dco_word %0d, model %0d", when, $signed(vif.dco_word), $signed(servo.dco_word())));
endtask

// One firmware update checked against the servo model
task firmware_checked(longint error_value, string when);
  bit [31:0] value;
  firmware_update(error_value);
  fw.get(SERVO_ERROR, value);
  check(value == 32'(TtsServoModel::saturate(error_value, 32)), $sformatf(
        "%s: SERVO_ERROR %0d", when, $signed(value)));
  check_servo(when);
endtask

// Holdover in the firmware mode, against the servo model, with the other sources faulted
task test_hold_firmware();
  bit [31:0] value;
  int filter_updates;
  int strobes;
  bring_up(0, 0);
  configure_servo(2, 0, 300, 4, 2000, 2, 1000, 5000, 4, 3, 2);
  fw.set(SERVO_OUT_LIMIT, 32'd200000);
  fw.set(SERVO_INT_LIMIT, 32'd150000);
  fw.set(SERVO_PRESET, 32'd1234);
  fw.set(SERVO_FW_TIMEOUT, 32'd3000);
  fw.set(SERVO_PULSE_TIMEOUT, 32'd1000);
  fw.set(SERVO_DMTD_TIMEOUT, 32'd1000);
  servo.stop();
  wait_cycles(20);
  check_servo("IDLE with a preset");

  // An error beyond a second cannot be stepped: it sets STEP_RANGE, uses up the step and runs the filter
  program_time(8, 32'h0, 32'h0, 1000);
  fw.set(SERVO_STEP_THRESHOLD, 32'd1000);
  servo_control(1, 0, 1);
  wait_cycles(20);
  strobes = dco_events.size();
  firmware_checked(100_000_000, "error beyond a second");
  firmware_checked(-5000, "error after the step is used");
  fw.get(SERVO_STATE, value);
  check(value[11] && value[12], $sformatf(
        "SERVO_STATE 0x%04h without STEP_RANGE and STEP_USED", value));

  // Track, lock and average
  for (int i = 0; i < 12; i++) firmware_checked(rng.range(-800, 800), $sformatf("update %0d", i));
  check(servo.state == STATE_LOCKED, "model not locked");
  fw.get(SERVO_STATE, value);
  check(value[8] && value[9], $sformatf(
        "SERVO_STATE 0x%04h without the DDMTD and pulse faults", value));

  // Clamps and the loss of lock
  firmware_checked(400000, "large error");
  firmware_checked(-400000, "large negative error");
  for (int i = 0; i < 8; i++) firmware_checked(rng.range(-800, 800), $sformatf("relock %0d", i));
  check(dco_events.size() - strobes == 24, $sformatf(
        "%0d o_dco_valid strobes for 24 updates", dco_events.size() - strobes));

  // Firmware timeout: hold the average
  wait_cycles(3500);
  servo.enter_holdover();
  check_servo("firmware timeout");
  for (int i = 0; i < 3; i++) firmware_checked(rng.range(-800, 800), $sformatf("resume %0d", i));
  check(servo.state == STATE_TRACK, "model not back in TRACK");

  // The hold command: updates while it is set are not good
  for (int i = 0; i < 5; i++)
    firmware_checked(rng.range(-800, 800), $sformatf("lock again %0d", i));
  servo_control(1, 1, 1);
  servo.enter_holdover();
  wait_cycles(20);
  check_servo("hold command");
  for (int i = 0; i < 4; i++) begin
    bit error;
    fw.firmware_error(rng.range(-800, 800), error);
    void'(servo.update(0, 0));
    wait_cycles(100);
    check_servo($sformatf("update while held %0d", i));
  end
  servo_control(1, 0, 1);
  for (int i = 0; i < 4; i++)
    firmware_checked(rng.range(-800, 800), $sformatf("after the hold %0d", i));
  servo_control(0);
  wait_cycles(20);
  check_servo("stopped");
  figure($sformatf("%0d updates checked against the servo model", servo.updates));
endtask

// Pulse-mode lock with the reference and helper clocks stopped, pulses removed and restored (T2)
task test_hold_pulse();
  real second;
  real boundary;
  local_time_t now_local;
  bit [31:0] value;
  int missing;
  bring_up(0, 0);
  second = 20000.0;
  osc.offset = 0.5e-6;
  program_time(8, 32'h0, 32'h0, int'(second));
  fw.set(TS_CTRL, 32'h0000_0104);
  configure_servo(1, 0, 3, 1, 5000, 0, 196608, 655360, 4, 3, 2);
  fw.set(SERVO_PULSE_TIMEOUT, 32'd3750);
  fw.set(SERVO_DMTD_TIMEOUT, 32'd1000);
  fw.set(SERVO_FW_TIMEOUT, 32'd1000);
  servo_control(1);

  // The first true second a little after the local one
  wait_cycles(1);
  now_local = model.local_time(0.0);
  boundary  = $realtime + (second - now_local.ns) + 0.7;
  missing   = 0;
  for (int k = 0; k < 60; k++) begin
    bit present;
    present = k < 30 || k >= 34;
    if (present) pulse_at(boundary + rng.uniform() - 0.5, 500.0);
    else wait_ns(boundary + 500.0 - $realtime);
    wait_cycles(300);
    if (present) pulse_update($sformatf("pulse %0d", k));
    if (k == 31) begin
      servo.enter_holdover();
      fw.get(INT_STATUS, value);
      check(value[IRQ_PULSE_MISSING], "no PULSE_MISSING after a missing pulse");
      fw.set(INT_STATUS, value);
      check_servo("pulses missing");
    end
    if (k == 33) begin
      fw.get(INT_STATUS, value);
      check(!value[IRQ_PULSE_MISSING], "PULSE_MISSING raised twice in one gap");
      fw.get(SERVO_STATE, value);
      check(value[9], $sformatf("SERVO_STATE 0x%04h without PULSE_FAULT in the gap", value));
    end
    if (k == 29) begin
      fw.get(SERVO_STATE, value);
      check(value[1:0] == 2'd2 && value[8] && value[10], $sformatf(
            "SERVO_STATE 0x%04h: LOCKED with the DDMTD and firmware faults expected", value));
    end
    boundary += second;
  end
  check(servo.state == STATE_LOCKED, "model not locked again after the pulses returned");
  figure($sformatf("%0d pulse updates checked against the servo model", servo.updates));
endtask

// Pop the pulse stamps, run the servo model on their errors and compare
task pulse_update(string when);
  stamp_t stamp;
  bit valid;
  longint x;
  do begin
    fw.pop(stamp, valid);
    if (!valid) break;
    board.score(stamp);
    if (stamp.source != 2'd2) continue;
    x = (longint'(stamp.ns) << 16) + longint'(stamp.frac);
    if (x >= (model.second_length() << 15)) x -= model.second_length() << 16;
    void'(servo.update(-x, 1));
  end while (valid);
  check_servo(when);
endtask

// Core reset in mid-traffic, with an access and a mark in the first cycle after it
task test_reset_core();
  bit [31:0] value;
  bit error;
  bit [7:0] seq;
  real phase;
  real delta;
  bit timed_out;
  longint edge_index;
  bring_up();
  osc.steered = 0;
  program_time(8, 32'h1357_9BDF, 32'h0, 3000);
  fw.set(PPS_WIDTH, 32'd12);
  fw.set(PPS_CTRL, 32'h1);
  stamps_setup(32'h3);
  configure_servo(2, 0, 100, 0, 100, 0, 1000, 5000, 4, 3, 2);
  fw.set(SERVO_FW_TIMEOUT, 32'd100000);
  servo_control(1);

  // Marks and register traffic until the reset; receive marks go on through it
  stop_traffic = 0;
  stop_receive = 0;
  fork
    while (!stop_traffic) begin
      tx_mark();
      wait_cycles(rng.range(5, 40));
    end
    while (!stop_receive) begin
      rx_mark(edge_index);
      wait_cycles(rng.range(5, 40));
    end
  join_none
  repeat (30) begin
    firmware_update(rng.range(-500, 500));
    fw.get(TOD_NS, value);
  end

  // Take the bus so that no transfer is open across the reset
  stop_traffic = 1;
  fw.set_handler(0);
  fw.bus.get(1);
  wait_cycles(rng.range(4, 60));
  core_reset(6);
  fork
    fw.apb.write(SCRATCH, 32'h55AA_1234, error);
    tx_mark();
  join
  fw.bus.put(1);
  check(!error, "write in the first cycle after the core reset refused");
  fw.get(SCRATCH, value);
  stop_receive = 1;
  wait_cycles(50);
  servo.stop();

  // Every register is back at its reset value
  foreach (REG_TABLE[i]) begin
    fw.get(REG_TABLE[i].address, value);
    case (REG_TABLE[i].address)
      // Disabling a running DDMTD may count as a rise of the lost flag, so these are reported only
      INT_STATUS, INT_PENDING, DMTD_LOST_COUNT, SERVO_STATE:
      figure($sformatf("%s reads 0x%08h after the core reset", reg_name(REG_TABLE[i].address), value
             ));
      default:
      if (!model.knows(REG_TABLE[i].address))
        check(value == REG_TABLE[i].reset, $sformatf(
              "%s reads 0x%08h after a core reset", reg_name(REG_TABLE[i].address), value));
    endcase
  end
  check_servo("after the core reset");

  // The DDMTD, the marks and the stamps work again from sequence 0
  stamps_setup(32'h3);
  next_result(seq, phase, delta, timed_out);
  check(!timed_out, "no DDMTD result after the core reset");
  check(wrap_cycle(phase - true_phase()) * osc.nominal < 0.05 && wrap_cycle(phase - true_phase()
        ) * osc.nominal > -0.05, $sformatf(
        "first phase after the core reset %.4f, true %.4f", phase, true_phase()));
  board.require_fine = 1;
  repeat (10) begin
    fork
      tx_mark();
      rx_mark(edge_index);
    join
    wait_cycles(rng.range(20, 100));
  end
  wait_cycles(200);
  check(board.scored[0] >= 10 && board.scored[1] >= 10, "stamps after the core reset");
endtask

// Ideal time of the next helper edge that samples the reference clock rising, after a time
function real next_reference_beat(real after);
  longint j;
  real position;
  j = longint'($floor((after - helper.phase) / helper.period)) + 1;
  repeat (2 * 65536) begin
    position = (helper.grid_time(j) - ref_clock.phase) / ref_clock.period;
    position -= $floor(position);
    if (position < (helper.period - ref_clock.period) / ref_clock.period)
      return helper.grid_time(j);
    j++;
  end
  return -1.0;
endfunction

// Helper reset in mid-traffic, released just before a reference beat edge
task test_reset_helper();
  bit [31:0] value;
  bit [7:0] seq;
  bit [7:0] last_seq;
  real phase;
  real delta;
  bit timed_out;
  real beat;
  int lost_before;
  bring_up();
  osc.steered = 0;
  fw.set(INT_ENABLE, 32'h3FFF);
  fw.set_handler(1);
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  for (int i = 0; i < 6; i++) begin
    next_result(seq, phase, delta, timed_out);
    if (i > 0) check(seq == last_seq + 1, $sformatf("result %0d after %0d", seq, last_seq));
    last_seq = seq;
  end
  fw.get(DMTD_LOST_COUNT, value);
  lost_before = int'(value);

  // Assert the reset half-way through a beat and release it one helper cycle before a reference edge
  wait_cycles(500);
  @(posedge vif.clk_dmtd);
  #0.1;
  vif.dmtd_rst_n = 0;
  wait_cycles(20);
  fw.get(DMTD_STATUS, value);
  check(value[1:0] == 2'b11, $sformatf("DMTD_STATUS 0x%04h while the helper reset lasts", value));
  beat = next_reference_beat($realtime + 1000.0);
  check(beat > 0.0, "no reference beat found");
  wait_ns(beat - helper.period / 2.0 - $realtime);
  vif.dmtd_rst_n = 1;
  note($sformatf("helper reset released %.3f ns before a reference beat edge", beat - $realtime));

  // Results come back numbered from 0, one by one, with the right phase
  for (int i = 0; i < 8; i++) begin
    next_result(seq, phase, delta, timed_out, 20000);
    if (timed_out) begin
      fail("no result after the helper reset");
      break;
    end
    if (i == 0) check(seq == 0, $sformatf("first result after the helper reset numbered %0d", seq));
    else check(seq == last_seq + 1, $sformatf("result %0d after %0d", seq, last_seq));
    last_seq = seq;
    check(wrap_cycle(phase - true_phase()) * osc.nominal < 0.05 && wrap_cycle(phase - true_phase()
          ) * osc.nominal > -0.05, $sformatf(
          "phase %.4f after the helper reset, true %.4f", phase, true_phase()));
  end
  fw.get(DMTD_LOST_COUNT, value);
  check(int'(value) == lost_before + 1, $sformatf(
        "DMTD_LOST_COUNT %0d after one helper reset, %0d before", value, lost_before));
  fw.get(DMTD_STATUS, value);
  check(value[1:0] == 2'b00, $sformatf("DMTD_STATUS 0x%04h after recovery", value));
  check(fw.irq_count[IRQ_REF_LOST] == 1, $sformatf(
        "%0d REF_LOST interrupts for one helper reset", fw.irq_count[IRQ_REF_LOST]));
endtask

// Reference reset in mid-traffic: no stamp from the reset, marks ignored during it and 8 cycles after
task test_reset_ref();
  longint edge_index;
  int earlier;
  bring_up();
  osc.steered = 0;
  stamps_setup(32'h2);
  board.require_fine = 1;
  for (int round = 0; round < 4; round++) begin
    // An odd or even number of marks leaves the toggle at 1 or 0
    repeat (round % 2 == 0 ? 3 : 2) begin
      rx_mark(edge_index);
      wait_ref_cycles(int'(rng.range(10, 50)));
    end
    // In odd rounds a mark one reference cycle before the reset, which is stamped
    earlier = int'(rx_counted) + round % 2;
    if (round % 2 == 1) rx_mark(edge_index);

    // A mark during the reset and one in the first cycle after it, both ignored
    fork
      ref_reset(6);
      begin
        wait_ref_cycles(2);
        rx_mark(edge_index);
      end
    join
    rx_mark(edge_index);
    wait_ref_cycles(12);
    check(rx_counted == earlier,
          "a mark in or just after the reference reset was counted by the bench");
    repeat (2) begin
      rx_mark(edge_index);
      wait_ref_cycles(int'(rng.range(10, 50)));
    end
  end
  wait_cycles(300);
  figure($sformatf(
         "%0d receive marks stamped, %0d ignored by the specification", rx_counted, rx_ignored));
endtask
