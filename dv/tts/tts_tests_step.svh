// Servo step and TOD_SECOND tests, included in TtsTest

// Cycles from an update's strobe to its output and step strobe, from the servo design document
localparam longint SERVO_LATENCY = SERVO_IN_FLIGHT + 1;

localparam longint SECOND_FULL = 1_000_000_000;
localparam longint SECOND_SHORT = 999_990_000;
localparam longint SECOND_RANGE = 999_999_000;
localparam bit [31:0] STEP_THRESHOLD_UNITS = 32'd65_536_000;

// Time of day after one cycle's addition, with the carry at a second length
function tod_t tod_advance(tod_t t, longint unsigned addend, longint second);
  longint unsigned value;
  longint unsigned limit;
  tod_t result;
  limit = longint'(second) << 32;
  value = TtsModel::packed_time(t) + addend;
  result.sec = t.sec;
  if (value >= limit) begin
    value -= limit;
    result.sec += 1;
  end
  result.ns   = 30'(value >> 32);
  result.frac = 32'(value);
  return result;
endfunction

// Time of day plus a signed offset in 2^-32 ns and a signed second count, with one carry or borrow
function tod_t tod_offset(tod_t t, longint delta, longint seconds, longint second);
  longint value;
  longint limit;
  tod_t   result;
  limit = second << 32;
  value = longint'(TtsModel::packed_time(t)) + delta;
  result.sec = t.sec + 48'(seconds);
  if (value >= limit) begin
    value -= limit;
    result.sec += 1;
  end else if (value < 0) begin
    value += limit;
    result.sec -= 1;
  end
  result.ns   = 30'(value >> 32);
  result.frac = 32'(value);
  return result;
endfunction

// A cycle named after the strobe cycle p
static function string after_strobe(longint offset);
  if (offset == 0) return "p";
  return $sformatf("p%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
endfunction

static function string show_time(tod_t t);
  return $sformatf("%0d s %0d ns 0x%08h", t.sec, t.ns, t.frac);
endfunction

// Run a read whose first access cycle is a given cycle; the bus must be free
task read_at(longint target, bit [11:0] address, output bit [31:0] data, output bit error);
  fw.bus.get(1);
  if (cycle < target - 1) wait_cycles(target - 1 - cycle);
  if (cycle != target - 1)
    fail($sformatf(
         "read of 0x%03h could not be placed in cycle %0d from cycle %0d", address, target, cycle));
  fw.apb.read(address, data, error);
  fw.bus.put(1);
endtask

task wait_until(longint target);
  if (cycle < target) wait_cycles(target - cycle);
endtask

// Servo on the DCO actuator with gains that make any run of the filter visible, and the model
// told of each step by the test instead of by the probe
task step_setup(int source);
  model.use_probe = 0;
  watching = 1;
  osc.steered = 0;
  configure_servo(source, 0, 2000, 4, 300, 0, 100000, 32'h7FFF_FFFF, 1, 1, 2);
  fw.set(SERVO_PRESET, 32'd4321);
  fw.set(SERVO_STEP_THRESHOLD, STEP_THRESHOLD_UNITS);
  fw.set(INT_ENABLE, 32'(1 << IRQ_SERVO_STEP));
  servo.stop();

  // Let the model judge o_pps across every step, which never makes an edge
  fw.set(PPS_WIDTH, 32'd20);
  fw.set(PPS_CTRL, 32'h1);
endtask

// Stop and start the servo with the step armed, and clear the interrupt status
task step_arm();
  bit [31:0] value;
  servo_control(0);
  servo_control(1, 0, 1);
  wait_cycles(4);
  fw.set(INT_STATUS, 32'h3FFF);
  fw.get(SERVO_STATE, value);
  check(value[12:11] == 2'b00, $sformatf(
        "SERVO_STATE 0x%04h after a start, STEP_USED and STEP_RANGE must be clear", value));
endtask

// Write a firmware error whose high word completes in cycle w
task firmware_at(longint w, longint error_value);
  bit [47:0] value;
  bit error;
  value = 48'(error_value);
  fw.set(SERVO_FW_ERROR_LO, value[31:0]);
  write_at(w, SERVO_FW_ERROR_HI, 32'(value[47:32]), error);
  check(!error, $sformatf("firmware error %0d refused", error_value));
endtask

// Output, integrator, average, update count and DCO word
task servo_snapshot(output bit [31:0] values[5]);
  fw.get(SERVO_OUT, values[0]);
  fw.get(SERVO_INTEG, values[1]);
  fw.get(SERVO_AVERAGE, values[2]);
  fw.get(SERVO_UPDATES, values[3]);
  values[4] = 32'(vif.dco_word);
endtask

// Check the cycles around a strobe in cycle p: T(p+1) and T(p+2) as given, and SERVO_STEP
// raised in INT_STATUS, so on o_irq, from cycle p + 1
task check_step_made(longint p, tod_t next, tod_t stepped, string when);
  wait_until(p + 4);
  if (!watched.exists(p - 3) || !watched.exists(p + 2)) begin
    fail($sformatf("%s: cycles around the strobe cycle %0d not recorded", when, p));
    return;
  end
  check(watched[p+1].pins.tod_sec == next.sec && watched[p+1].pins.tod_ns == next.ns, $sformatf(
        "%s: time of day %0d s %0d ns in the cycle after the strobe, expected %s", when,
        watched[p+1].pins.tod_sec, watched[p+1].pins.tod_ns, show_time(next)));
  check(watched[p+2].pins.tod_sec == stepped.sec && watched[p+2].pins.tod_ns == stepped.ns,
        $sformatf("%s: time of day %0d s %0d ns two cycles after the strobe, expected %s", when,
                  watched[p+2].pins.tod_sec, watched[p+2].pins.tod_ns, show_time(stepped)));
  check(watched[p+2].now == stepped, $sformatf(
        "%s: model time %s after the step, the step rule gives %s", when,
        show_time(watched[p+2].now), show_time(stepped)));
  for (longint c = p - 3; c <= p + 2; c++)
    check(watched[c].pins.irq === (c > p), $sformatf(
          "%s: o_irq %b in cycle %s, SERVO_STEP expected from the cycle after the strobe p", when,
          watched[c].pins.irq, after_strobe(c - p)));
endtask

// Check that nothing happens to the time of day and the interrupt around a dropped strobe
task check_step_dropped(longint p, string when);
  tod_t plain;
  wait_until(p + 5);
  if (!watched.exists(p - 3) || !watched.exists(p + 4)) begin
    fail($sformatf("%s: cycles around the strobe cycle %0d not recorded", when, p));
    return;
  end
  for (longint c = p - 3; c <= p + 3; c++) begin
    plain = tod_advance(watched[c].now, watched[c].addend, watched[c].second);
    check(watched[c+1].pins.tod_sec == plain.sec && watched[c+1].pins.tod_ns == plain.ns,
          $sformatf("%s: time of day %0d s %0d ns in cycle %s, expected %s", when,
                    watched[c+1].pins.tod_sec, watched[c+1].pins.tod_ns, after_strobe(c + 1 - p),
                    show_time(plain)));
    check(watched[c].pins.irq === 1'b0, $sformatf(
          "%s: o_irq %b in cycle %s after a dropped step", when, watched[c].pins.irq,
          after_strobe(c - p)));
  end
endtask

// Registers after a step update whose strobe was in cycle p: STEP_USED, STEP_RANGE when dropped,
// SERVO_STEP only when made, the error, one more update, and the output, J and H unchanged
task check_after_step(longint p, bit made, longint offset, bit [31:0] prior[5], string when);
  bit [31:0] value;
  bit [31:0] after[5];
  fw.get(SERVO_STATE, value);
  check(value[12] && value[11] == !made, $sformatf(
        "%s: SERVO_STATE 0x%04h, STEP_USED expected set and STEP_RANGE %s", when, value,
        made ? "clear" : "set"));
  fw.get(INT_STATUS, value);
  check(value[IRQ_SERVO_STEP] == made, $sformatf(
        "%s: INT_STATUS 0x%04h, SERVO_STEP expected %s", when, value, made ? "set" : "clear"));
  fw.set(INT_STATUS, value);
  fw.get(SERVO_ERROR, value);
  check(value == 32'(TtsServoModel::saturate(offset, 32)), $sformatf(
        "%s: SERVO_ERROR 0x%08h for an error of %0d", when, value, offset));
  servo_snapshot(after);
  check(after[0] == prior[0], $sformatf(
        "%s: SERVO_OUT %0d, was %0d before the step", when, $signed(after[0]), $signed(prior[0])));
  check(after[1] == prior[1], $sformatf(
        "%s: SERVO_INTEG %0d, was %0d before the step", when, $signed(after[1]),
        $signed(prior[1])));
  check(after[2] == prior[2], $sformatf(
        "%s: SERVO_AVERAGE %0d, was %0d before the step", when, $signed(after[2]),
        $signed(prior[2])));
  check(after[4] == prior[4], $sformatf(
        "%s: o_dco_word %0d, was %0d before the step", when, $signed(after[4][23:0]),
        $signed(prior[4][23:0])));
  check(after[3] == prior[3] + 1, $sformatf(
        "%s: SERVO_UPDATES %0d, was %0d before the step update", when, after[3], prior[3]));
  foreach (dco_events[i])
    check(dco_events[i].cycle < p - SERVO_LATENCY || dco_events[i].cycle > p + 4, $sformatf(
          "%s: o_dco_valid in cycle %s of a step", when, after_strobe(dco_events[i].cycle - p)));
endtask

// A firmware error taken as a step, checked in every cycle around its strobe
task firmware_step(longint offset, string when);
  longint w;
  longint p;
  bit [31:0] prior[5];
  tod_t next;
  tod_t stepped;
  tod_t t;
  servo_snapshot(prior);
  w = cycle + 8;
  p = w + 1 + SERVO_LATENCY;
  model.planned_step_cycle = p;
  model.planned_step_offset = offset;
  firmware_at(w, offset);
  check(servo.update(offset, 1) == UPDATE_STEP, $sformatf("%s: servo model makes no step", when));
  wait_until(p + 4);
  next = tod_advance(watched[p].now, watched[p].addend, watched[p].second);
  stepped = tod_offset(watched[p+1].now, longint'(watched[p+1].addend) + (offset <<< 16), 0,
                       watched[p+1].second);
  check_step_made(p, next, stepped, when);
  check_after_step(p, 1, offset, prior, when);
  fw.read_time(t);
  note($sformatf("%s: stepped by %0d units to %s in strobe cycle %0d + 2", when, offset,
                 show_time(stepped), p));
endtask

// A firmware error that must run the filter, with no step, no SERVO_STEP and the output loaded
// in the strobe cycle that a step would have had. The state and H are compared only when asked,
// because the specification does not say whether a step update in LOCKED keeps the lock.
task firmware_filter(longint error_value, string when, bit whole_state = 1);
  longint w;
  longint p;
  bit [31:0] value;
  bit loaded;
  w = cycle + 4;
  p = w + 1 + SERVO_LATENCY;
  firmware_at(w, error_value);
  check(servo.update(error_value, 1) == UPDATE_FILTER, $sformatf(
        "%s: servo model expects a step", when));
  wait_until(p + 8);
  loaded = 0;
  foreach (dco_events[i]) if (dco_events[i].cycle == p) loaded = 1;
  check(loaded, $sformatf("%s: no o_dco_valid in cycle %0d, 19 cycles after the update's strobe",
                          when, p));
  for (longint c = p - 2; c <= p + 4; c++)
    check(watched.exists(c) && watched[c].pins.irq === 1'b0, $sformatf(
          "%s: o_irq in cycle %s of an update that must not step", when, after_strobe(c - p)));
  fw.get(INT_STATUS, value);
  check(!value[IRQ_SERVO_STEP], $sformatf("%s: SERVO_STEP raised without a step", when));
  if (whole_state) check_servo(when);
  else begin
    fw.get(SERVO_OUT, value);
    check(value == 32'(servo.out), $sformatf(
          "%s: SERVO_OUT %0d, model %0d", when, $signed(value), servo.out));
    fw.get(SERVO_INTEG, value);
    check(value == 32'(servo.integ >>> 16), $sformatf(
          "%s: SERVO_INTEG %0d, model %0d", when, $signed(value), servo.integ >>> 16));
    check(vif.dco_word === servo.dco_word(), $sformatf(
          "%s: o_dco_word %0d, model %0d", when, $signed(vif.dco_word), $signed(servo.dco_word())));
  end
  note($sformatf("%s: filter run, output %0d loaded in cycle %0d", when, servo.out, p));
endtask

// A pulse in the first half of the present cycle, whose error the servo takes as a step
task pulse_step(string when);
  longint k;
  longint p;
  longint x;
  longint stamp_value;
  longint second;
  tod_t next;
  tod_t stepped;
  tod_t t;
  stamp_t stamp;
  bit valid;
  bit [31:0] prior[5];
  servo_snapshot(prior);
  wait_cycles(2);

  // The falling edge inside cycle k sees the pulse first, so the stamp is T(k) + (A(k) >> 18)
  k = cycle;
  second = model.second_length();
  stamp_value = (longint'(model.now.ns) << 16) + longint'(model.now.frac[31:16]) +
      longint'(model.addend >> 18);
  if (stamp_value >= second << 16) stamp_value -= second << 16;
  x = stamp_value;
  if (x >= second << 15) x -= second << 16;

  // The stamp is written in k + 5, reaches the servo in k + 6 and strobes its step 19 cycles later
  p = k + 6 + SERVO_LATENCY;
  model.planned_step_cycle = p;
  model.planned_step_offset = -x;
  pulse_at($realtime + 2.0, 100.0);
  check(servo.update(-x, 1) == UPDATE_STEP, $sformatf("%s: servo model makes no step", when));
  wait_until(p + 4);
  next = tod_advance(watched[p].now, watched[p].addend, watched[p].second);
  stepped = tod_offset(watched[p+1].now, longint'(watched[p+1].addend) - (x <<< 16), 0,
                       watched[p+1].second);
  check_step_made(p, next, stepped, when);

  // The stamp that made the update, when the FIFO takes pulses
  if (model.regs[TS_CTRL][2]) begin
    fw.pop(stamp, valid);
    if (valid) board.score(stamp);
    check(valid && stamp.source == 2'd2 && (longint'(stamp.ns) << 16) + longint'(stamp.frac) ==
          stamp_value, $sformatf(
          "%s: popped stamp valid %b source %0d %0d ns 0x%04h, expected a pulse stamp of %0d units",
          when, valid, stamp.source, stamp.ns, stamp.frac, stamp_value));
  end
  check_after_step(p, 1, -x, prior, when);
  fw.read_time(t);
  note($sformatf("%s: pulse stamped %0d units into the second, stepped to %s", when,
                 stamp_value, show_time(stepped)));
endtask

// Steps of the firmware and pulse modes, the step used up, and a start that re-arms it
task test_servo_step();
  bit [31:0] value;
  bring_up(0, 0);
  step_setup(2);
  set_time(48'd5000, 30'd600_000_000);

  // An error at the threshold runs the filter, then firmware steps forward over a second boundary
  // and back over one
  step_arm();
  firmware_filter(longint'(STEP_THRESHOLD_UNITS), "firmware error at the step threshold");
  firmware_step((longint'(500_000_000) << 16) + 12345, "firmware step forward");
  firmware_filter(longint'(3_000_000) << 16, "firmware error after the step");
  fw.get(SERVO_STATE, value);
  check(value[12] && !value[11], $sformatf("SERVO_STATE 0x%04h after the step was used", value));
  step_arm();
  firmware_step(-(longint'(700_000_000) << 16) - 777, "firmware step back");

  // Without STEP every error runs the filter
  servo_control(0);
  servo_control(1, 0, 0);
  wait_cycles(4);
  firmware_filter(-(longint'(2_000_000) << 16), "firmware error with STEP clear");

  // Pulse mode: a pulse early in the second steps back, one late in the second steps forward
  servo_control(0);
  configure_servo(1, 0, 2000, 4, 300, 0, 100000, 32'h7FFF_FFFF, 1, 1, 2);
  fw.set(TS_CTRL, 32'h0000_0104);
  set_time(48'd7000, 30'd3_000_000, 16'h1234);
  step_arm();
  pulse_step("pulse step back");
  set_time(48'd8000, 30'd999_000_000, 16'hFEDC);
  step_arm();
  pulse_step("pulse step forward");

  // A pulse that makes no FIFO entry reaches the servo in the same cycle
  fw.set(TS_CTRL, 32'h0000_0100);
  set_time(48'd9000, 30'd250_000_000, 16'h0F0F);
  step_arm();
  pulse_step("pulse step without a FIFO entry");
  figure($sformatf("5 steps checked in the cycles around their strobes, %0d PPS edges",
                   model.pps_count));
endtask

// TOD_SECOND writes completing from 4 cycles before to 4 cycles after a step strobe
task test_step_second_write();
  int refused;
  bring_up(0, 0);
  step_setup(2);
  refused = 0;
  for (int k = -4; k <= 4; k++) second_write_round(k, refused);
  check(refused == 1, $sformatf(
        "%0d TOD_SECOND writes refused, expected only the one in the strobe cycle", refused));
  figure($sformatf("9 write offsets around the strobe, %0d refused, %0d PPS edges", refused,
                   model.pps_count));
endtask

// One step landing between the short and the full second, with a write of the short second
// completing k cycles after the strobe
task second_write_round(int k, ref int refused);
  longint w;
  longint p;
  longint offset;
  longint later;
  bit error;
  bit [31:0] value;
  bit [31:0] prior[5];
  tod_t next;
  tod_t stepped;
  tod_t t;
  string when;
  string outcome;
  when = $sformatf("TOD_SECOND write in cycle %s", after_strobe(k));
  if (model.second_length() != SECOND_FULL) fw.set(TOD_SECOND, 32'(SECOND_FULL));
  set_time(48'(1000 + 10 * (k + 4)), 30'd300_000_000);
  step_arm();
  servo_snapshot(prior);
  w = cycle + 8;
  p = w + 1 + SERVO_LATENCY;

  // Aim T(p+2) at 5 us before the full second, which is past the short one
  offset = ((SECOND_FULL - 5000) << 32) - longint'(TtsModel::packed_time(model.now)) -
      (p + 2 - cycle) * longint'(model.addend);
  offset = (offset >>> 16) + rng.range(0, 65535);
  model.planned_step_cycle = p;
  model.planned_step_offset = offset;
  firmware_at(w, offset);
  void'(servo.update(offset, 1));
  write_at(p + k, TOD_SECOND, 32'(SECOND_SHORT), error);
  if (error) refused++;
  check(error == (k == 0), $sformatf("%s: o_pslverr %b", when, error));
  wait_until(p + 4);
  next = tod_advance(watched[p].now, watched[p].addend, watched[p].second);
  stepped = tod_offset(watched[p+1].now, longint'(watched[p+1].addend) + (offset <<< 16), 0,
                       watched[p+1].second);
  check((stepped.ns < 30'd100_000) == (k < 0), $sformatf(
        "%s: the step lands on %s, which does not show the second length held after the strobe",
        when, show_time(stepped)));
  check_step_made(p, next, stepped, when);
  fw.get(TOD_SECOND, value);
  check(value == 32'(k == 0 ? SECOND_FULL : SECOND_SHORT), $sformatf(
        "%s: TOD_SECOND reads %0d after the write", when, value));
  check_after_step(p, 1, offset, prior, when);
  fw.read_time(t);

  // After a later write the stepped time is past the short second and carries once
  later = p + 2;
  while (later < p + 12 && watched[later+1].pins.tod_sec == watched[later].pins.tod_sec) later++;
  if (error) outcome = "refused";
  else outcome = "accepted";
  if (later < p + 12)
    outcome = {outcome, $sformatf(", next carry in cycle %s", after_strobe(later + 1 - p))};
  note($sformatf("%s: %s, stepped to %s", when, outcome, show_time(stepped)));
endtask

// Steps just inside and outside S·2^16 for a second length shortened shortly before the strobe
task test_step_second_range();
  longint limit;
  bring_up(0, 0);
  step_setup(2);
  limit = SECOND_RANGE << 16;
  range_round(limit - 1, -1, 1, "just inside, write at strobe -1");
  range_round(limit, -1, 1, "at the limit, write at strobe -1");
  firmware_filter(longint'(3_000_000) << 16, "firmware error after a dropped step", 0);
  range_round(limit + 1, -2, 0, "just outside, write at strobe -2");
  range_round(-(limit - 1), -1, 1, "negative just inside, write at strobe -1");
  range_round(-limit, -2, 0, "negative at the limit, write at strobe -2");
  range_round(-(limit + 1), -1, 1, "negative just outside, write at strobe -1");
  range_round(limit, 0, 2, "at the limit, write in the strobe cycle");
  figure($sformatf("7 steps at the range limit of a shortened second, %0d PPS edges",
                   model.pps_count));
endtask

// Lock, then a firmware step of the given offset with the range second written j cycles after
// the strobe and SERVO_STATE read with its first access cycle r cycles after it
task range_round(longint offset, int j, int r, string when);
  longint w;
  longint p;
  bit made;
  bit error;
  bit [31:0] value;
  bit [31:0] prior[5];
  tod_t next;
  tod_t stepped;
  tod_t t;
  if (model.second_length() != SECOND_FULL) fw.set(TOD_SECOND, 32'(SECOND_FULL));
  set_time(48'(rng.range(1, 1 << 40)), 30'd500_000_000, 16'(rng.below(65536)));
  step_arm();

  // Two small errors lock the loop and move H, so that a filter run would show
  firmware_update(2000);
  firmware_update(-1500);
  check_servo({when, ": locked before the step"});
  servo_snapshot(prior);
  w = cycle + 8;
  p = w + 1 + SERVO_LATENCY;
  made = j >= 0 ? 1 : TtsServoModel::magnitude(offset) < (SECOND_RANGE << 16);
  model.planned_step_cycle = p;
  model.planned_step_offset = offset;
  firmware_at(w, offset);
  check(servo.update(offset, 1) == UPDATE_STEP, $sformatf(
        "%s: servo model makes no step on the full second", when));
  write_at(p + j, TOD_SECOND, 32'(SECOND_RANGE), error);
  check(error == (j == 0), $sformatf("%s: o_pslverr %b", when, error));
  read_at(p + r, SERVO_STATE, value, error);
  check(!error && value[11] == (!made && r > 0), $sformatf(
        "%s: SERVO_STATE 0x%04h read in cycle %s", when, value, after_strobe(r)));
  if (made) begin
    next = tod_advance(watched[p].now, watched[p].addend, watched[p].second);
    stepped = tod_offset(watched[p+1].now, longint'(watched[p+1].addend) + (offset <<< 16), 0,
                         watched[p+1].second);
    check_step_made(p, next, stepped, when);
  end else begin
    servo.step_range = 1;
    check_step_dropped(p, when);
  end
  check_after_step(p, made, offset, prior, when);
  fw.read_time(t);
  if (made) note($sformatf("%s: step of %0d units made", when, offset));
  else note($sformatf("%s: step of %0d units dropped", when, offset));
endtask

// A commit step or set and a servo step on one cycle, and commits one cycle either side
task test_step_commit();
  tod_t shadow;
  bring_up(0, 0);
  step_setup(2);
  shadow = '{sec: 48'd5, ns: 30'd900_000_000, frac: 32'h1234_0000};
  commit_round(48'd20000, 30'd900_000_000, longint'(900_000_000) << 16, shadow, 2'b10, 0,
               "step commit in the strobe cycle");
  commit_round(48'd21000, 30'd900_000_000, longint'(900_000_000) << 16, shadow, 2'b10, -1,
               "step commit one cycle before the strobe");
  commit_round(48'd22000, 30'd900_000_000, longint'(900_000_000) << 16, shadow, 2'b10, 1,
               "step commit one cycle after the strobe");
  shadow = '{sec: 48'hFFFF_FFFF_FFFD, ns: 30'd50_000_000, frac: 32'hABCD_0000};
  commit_round(48'd23000, 30'd100_000_000, -(longint'(950_000_000) << 16) - 99, shadow, 2'b10, 0,
               "backward step commit in the strobe cycle");
  shadow = '{sec: 48'd4242, ns: 30'd123_456_789, frac: 32'h5555_0000};
  commit_round(48'd24000, 30'd400_000_000, longint'(300_000_000) << 16, shadow, 2'b01, 0,
               "set commit in the strobe cycle");
  figure($sformatf("5 commits around a servo step, %0d PPS edges", model.pps_count));
endtask

// A servo step and a commit completing j cycles after its strobe
task commit_round(bit [47:0] seconds, bit [29:0] nanoseconds, longint offset, tod_t shadow,
                  bit [1:0] command, int j, string when);
  longint w;
  longint p;
  longint commit_delta;
  bit error;
  bit [31:0] prior[5];
  tod_t next;
  tod_t stepped;
  tod_t after;
  tod_t t;
  set_time(seconds, nanoseconds);
  step_arm();
  fw.set(TOD_SHADOW_NS, 32'(shadow.ns));
  fw.set(TOD_SHADOW_SEC_LO, shadow.sec[31:0]);
  fw.set(TOD_SHADOW_SEC_HI, 32'(shadow.sec[47:32]));
  fw.set(TOD_SHADOW_FRAC, 32'(shadow.frac[31:16]));
  servo_snapshot(prior);
  w = cycle + 8;
  p = w + 1 + SERVO_LATENCY;
  model.planned_step_cycle = p;
  model.planned_step_offset = offset;
  firmware_at(w, offset);
  check(servo.update(offset, 1) == UPDATE_STEP, $sformatf("%s: servo model makes no step", when));
  write_at(p + j, TOD_COMMIT, 32'(command), error);
  check(!error, $sformatf("%s: commit refused", when));
  wait_until(p + 6);

  // The commit acts on T(p+j+2), and on one cycle the servo step goes first
  commit_delta = longint'(TtsModel::packed_time(shadow));
  next = tod_advance(watched[p].now, watched[p].addend, watched[p].second);
  if (j == -1)
    next = tod_offset(watched[p].now, longint'(watched[p].addend) + commit_delta,
                      TtsModel::sign_extend(longint'(shadow.sec), 48), watched[p].second);
  stepped = tod_offset(watched[p+1].now, longint'(watched[p+1].addend) + (offset <<< 16), 0,
                       watched[p+1].second);
  if (j == 0 && command == 2'b10)
    stepped = tod_offset(stepped, commit_delta, TtsModel::sign_extend(longint'(shadow.sec), 48),
                         watched[p+1].second);
  if (j == 0 && command == 2'b01) stepped = shadow;
  check_step_made(p, next, stepped, when);
  if (j == 1) begin
    after = tod_offset(watched[p+2].now, longint'(watched[p+2].addend) + commit_delta,
                       TtsModel::sign_extend(longint'(shadow.sec), 48), watched[p+2].second);
    check(watched[p+3].pins.tod_sec == after.sec && watched[p+3].pins.tod_ns == after.ns,
          $sformatf("%s: time of day %0d s %0d ns three cycles after the strobe, expected %s",
                    when, watched[p+3].pins.tod_sec, watched[p+3].pins.tod_ns, show_time(after)));
  end
  check_after_step(p, 1, offset, prior, when);
  fw.read_time(t);
  note($sformatf("%s: %s two cycles after the strobe", when, show_time(stepped)));
endtask
