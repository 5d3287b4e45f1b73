// Servo tests

class ServoTests extends ServoBench;

  function new(virtual servo_if vif);
    super.new(vif);
  endfunction

  task run(string name);
    test_name = name;
    $display("- tts_servo.%s: seed %0d", name, seed);
    in.rst_n = 0;
    run_cycles(4);
    in.rst_n = 1;
    case (name)
      "registers":        test_registers();
      "exact_dmtd":       test_exact(SRC_DMTD);
      "exact_pulse":      test_exact(SRC_PULSE);
      "exact_firmware":   test_exact(SRC_FIRMWARE);
      "response_dmtd":    test_response_dmtd();
      "response_rate":    test_response_rate();
      "latency":          test_latency();
      "clamps":           test_clamps();
      "step":             test_step();
      "lock":             test_lock();
      "holdover":         test_holdover();
      "holdover_other":   test_holdover_other();
      "mode_change":      test_mode_change();
      "timeouts":         test_timeouts();
      "reset_mid_update": test_reset_mid_update();
      "error_forms":      test_error_forms();
      "cancel":           test_cancel();
      default:            fail($sformatf("no test named %s", name));
    endcase
    if (errors == 0) $display("PASS tts_servo.%s", name);
    else $display("FAIL tts_servo.%s: %s (%0d errors)", name, first_error, errors);
  endtask

  // Start a run with one source and actuator
  task start(int source, bit rate = 0, bit [31:0] extra = 0);
    write_reg(SERVO_CTRL, 32'(source) | (rate ? CTRL_RATE : 0) | extra);
    write_reg(SERVO_CTRL, 32'(source) | (rate ? CTRL_RATE : 0) | extra | CTRL_RUN);
  endtask

  task stop(int source, bit rate = 0);
    write_reg(SERVO_CTRL, 32'(source) | (rate ? CTRL_RATE : 0));
  endtask

  // One firmware update, committed and shown on the outputs
  task fw_update(longint error);
    fw_error(error);
    settle();
  endtask

  task gains(int kp_mant, int kp_shift, int ki_mant, int ki_shift);
    write_setting(SERVO_KP, {10'h0, 6'(kp_shift), 16'(kp_mant)});
    write_setting(SERVO_KI, {10'h0, 6'(ki_shift), 16'(ki_mant)});
  endtask

  // Reset values, read-back and refusals
  task test_registers();
    bit [11:0] addresses[23];
    bit [31:0] resets[23];
    bit [31:0] masks[23];
    bit [31:0] value;
    bit [31:0] data;
    bit refused;

    addresses = '{
        SERVO_CTRL,
        SERVO_STATE,
        SERVO_KP,
        SERVO_KI,
        SERVO_OUT_LIMIT,
        SERVO_INT_LIMIT,
        SERVO_SETPOINT,
        SERVO_SETPOINT_SLEW,
        SERVO_STEP_THRESHOLD,
        SERVO_LOCK_THRESHOLD,
        SERVO_UNLOCK_THRESHOLD,
        SERVO_COUNTS,
        SERVO_PRESET,
        SERVO_FW_ERROR_LO,
        SERVO_FW_ERROR_HI,
        SERVO_FW_TIMEOUT,
        SERVO_PULSE_TIMEOUT,
        SERVO_DMTD_TIMEOUT,
        SERVO_OUT,
        SERVO_ERROR,
        SERVO_AVERAGE,
        SERVO_INTEG,
        SERVO_UPDATES
    };
    resets = '{
        0,
        0,
        0,
        0,
        32'h007F_FFFF,
        32'h007F_FFFF,
        0,
        0,
        32'hFFFF_FFFF,
        0,
        0,
        32'h0008_0808,
        0,
        0,
        0,
        125_000_000,
        137_500_000,
        262_144,
        0,
        0,
        0,
        0,
        0
    };
    masks = '{
        32'h0000_0067,
        0,
        32'h003F_FFFF,
        32'h003F_FFFF,
        32'h7FFF_FFFF,
        32'h7FFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h000F_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        0,
        0,
        0,
        0,
        0
    };

    $display("- reset values");
    foreach (addresses[i]) expect_reg(addresses[i], resets[i], "reset value");

    $display("- read-back of every writable register");
    write_reg(SERVO_CTRL, SRC_FIRMWARE);
    for (int round = 0; round < 20; round++) begin
      foreach (addresses[i]) begin
        if (masks[i] == 0 || addresses[i] == SERVO_CTRL) continue;
        value = 32'(rng.next64());
        if (addresses[i] == SERVO_COUNTS) value = value | 32'h0000_0101;
        write_reg(addresses[i], value);
        expect_reg(addresses[i], value & masks[i], "read-back");
      end
    end
    for (int source = 0; source < 3; source++) begin
      value = 32'(source) | (32'(rng.next64()) & 32'hFFFF_FF64);
      write_reg(SERVO_CTRL, value);
      expect_reg(SERVO_CTRL, value & 32'h0000_0067, "control read-back");
      write_reg(SERVO_CTRL, 32'(source));
    end

    $display("- refusals");
    for (bit [11:0] addr = 12'h35C; addr < 12'h400 && addr >= 12'h35C; addr += 4) begin
      try_write(addr, 32'(rng.next64()), refused);
      check(refused, $sformatf("write to unmapped 0x%03h accepted", addr));
      access (0, addr, 0, refused, data);
      check(refused && data == 0, $sformatf("read of unmapped 0x%03h accepted", addr));
    end
    foreach (addresses[i]) begin
      if (masks[i] != 0 || addresses[i] == SERVO_CTRL) continue;
      try_write(addresses[i], 32'hFFFF_FFFF, refused);
      check(refused, $sformatf("write to read-only 0x%03h accepted", addresses[i]));
    end
    write_reg(SERVO_CTRL, SRC_PULSE);
    try_write(SERVO_CTRL, 32'h13, refused);
    check(refused, "source 3 accepted");
    expect_reg(SERVO_CTRL, SRC_PULSE, "control after a refused source");
    write_reg(SERVO_COUNTS, 32'h0005_0403);
    try_write(SERVO_COUNTS, 32'h0005_0400, refused);
    check(refused, "lock count 0 accepted");
    try_write(SERVO_COUNTS, 32'h0005_0003, refused);
    check(refused, "resume count 0 accepted");
    expect_reg(SERVO_COUNTS, 32'h0005_0403, "counts after refusals");
    write_reg(SERVO_CTRL, SRC_FIRMWARE);
    write_reg(SERVO_FW_ERROR_HI, 32'h1234);
    write_reg(SERVO_CTRL, SRC_PULSE);
    try_write(SERVO_FW_ERROR_HI, 32'h0000_5678, refused);
    check(refused, "firmware error written with the pulse source");
    expect_reg(SERVO_FW_ERROR_HI, 32'h1234, "firmware error after a refusal");
    write_reg(SERVO_CTRL, SRC_DMTD);
    try_write(SERVO_FW_ERROR_HI, 32'h0000_5678, refused);
    check(refused, "firmware error written with the DDMTD source");
    expect_reg(SERVO_UPDATES, 0, "updates after refused firmware errors");
  endtask

  // Random traffic in one mode, every output against the model in every cycle
  task test_exact(int source);
    longint next_update;
    longint end_cycle;
    longint fault_end;
    longint measure;
    int updates_target;
    int restarts;
    bit rate;
    bit refused;
    bit [31:0] data;

    updates_target = 1500;
    end_cycle = 1_000_000;
    restarts = 0;
    configure_random(source, rate);
    start(source, rate, rng.chance(50) ? CTRL_STEP : 0);
    next_update = cycle + 50;
    fault_end   = 0;

    while (model.accepted < updates_target && cycle < end_cycle) begin
      // Updates of the selected source, sometimes too close together
      if (cycle >= next_update) begin
        deliver(source, 1);
        next_update = cycle + (rng.chance(3) ? rng.range(1, 18) : rng.range(19, 400));
        continue;
      end

      // Faults and hold
      if (fault_end != 0 && cycle >= fault_end) begin
        in.dmtd_lost = 0;
        in.dmtd_mismatch = 0;
        fault_end = 0;
      end
      if (fault_end == 0 && rng.chance(1) && rng.chance(20)) begin
        if (rng.chance(50)) in.dmtd_lost = 1;
        else in.dmtd_mismatch = 1;
        fault_end = cycle + rng.range(1, 800);
      end

      case (rng.below(
          1000
      ))
        0, 1, 2: deliver((source + 1 + rng.below(2)) % 3, 0);
        3, 4: dmtd_result(rng.next64(), 0);
        5:
        write_reg(SERVO_CTRL,
                  model.run ? (32'(source) | (rate ? CTRL_RATE : 0) | CTRL_RUN | (rng.chance(50
                  ) ? CTRL_HOLD : 0) | (model.step_enable ? CTRL_STEP : 0)) :
                      32'(source) | (rate ? CTRL_RATE : 0));
        6: begin
          // Stop, change the mode's settings, start again
          stop(source, rate);
          run_cycles(rng.range(0, 3));
          if (rng.chance(30)) rate = !rate;
          if (rng.chance(30)) configure_random(source, rate);
          start(source, rate, rng.chance(50) ? CTRL_STEP : 0);
          restarts++;
        end
        7: begin
          try_write(SERVO_CTRL, 32'((source + 1) % 3) | CTRL_RUN, refused);
          try_write(SERVO_CTRL, 32'(source) | (rate ? 0 : CTRL_RATE) | CTRL_RUN, refused);
        end
        8: if (source != SRC_FIRMWARE) try_write(SERVO_FW_ERROR_HI, 32'(rng.next64()), refused);
        9: if (source == SRC_DMTD) write_setting(SERVO_SETPOINT, 32'(rng.range(-40000, 40000)));
        10: write_reg(SERVO_PRESET, 32'(rng.range(-100000, 100000)));
        11:
        if (rng.chance(5)) begin
          core_reset(rng.range(1, 3));
          configure_random(source, rate);
          start(source, rate, rng.chance(50) ? CTRL_STEP : 0);
          restarts++;
        end
        12:
        write_setting(SERVO_COUNTS, {
                      12'h0, 4'(rng.below(16)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))});
        default: begin
          if (rng.chance(10)) begin
            read_reg(12'h300 + 12'(4 * rng.below(23)), data);
          end else begin
            tick();
          end
        end
      endcase
    end
    wait_idle();
    run_cycles(4);
    $display("- %0d updates taken, %0d dropped, %0d cancelled, %0d state changes, %0d restarts",
             model.accepted, model.dropped, model.cancelled, model.state_changes, restarts);
    check(model.accepted >= updates_target, "too few updates in the cycle budget");
    check(model.state_changes >= 20, "too few state changes");
    check(events[EV_HOLD_ENTERED] > 0 && events[EV_LOCK_GAINED] > 0 && events[EV_LOCK_LOST] > 0,
          "a state was never reached");
  endtask

  // Random settings and plant for one mode
  task configure_random(int source, bit rate);
    real dco_gain;
    real rate_gain;
    real drift;
    int kp_shift;
    int kp_mant;
    int ki_mant;
    int ki_shift;
    bit [31:0] lock;

    in.second_next = rng.chance(50) ? 30'd1_000_000 : 30'(rng.range(1000, 1_000_000_000));
    if (source == SRC_DMTD) begin
      dco_gain = 1.0e-8 * 65536.0;
      rate_gain = 0.0;
      drift = (rng.uniform() - 0.5) * 4.0e-6 * 65536.0;
      kp_shift = rate ? 20 : 12;
    end else begin
      dco_gain = 1.0e-8 * 8.0 * 65536.0;
      rate_gain = 1.0 / 65536.0;
      drift = (rng.uniform() - 0.5) * 4.0e-6 * 8.0 * 65536.0;
      kp_shift = rate ? 8 : 15;
    end
    plant = new((rng.uniform() - 0.5) * 60000.0, drift, dco_gain, rate_gain, 20.0,
                64'(seed) + 64'(cycle));
    kp_mant = int'(rng.range(2000, 12000));
    ki_mant = int'(rng.range(100, 8000));
    ki_shift = int'(rng.range(0, 3));
    if (rng.chance(10)) begin
      kp_mant  = int'(rng.next64() & 16'hFFFF);
      kp_shift = rng.below(64);
      ki_mant  = int'(rng.next64() & 16'hFFFF);
      ki_shift = rng.below(64);
    end
    gains(kp_mant, kp_shift, ki_mant, rng.chance(80) ? ki_shift : rng.below(64));
    write_setting(SERVO_OUT_LIMIT, rng.chance(30) ? 32'(rng.range(100, 100000)) : 32'(rng.range(
                  1 << 20, 32'h7FFF_FFFF)));
    write_setting(SERVO_INT_LIMIT, rng.chance(30) ? 32'(rng.range(100, 100000)) : 32'(rng.range(
                  1 << 20, 32'h7FFF_FFFF)));
    write_setting(SERVO_SETPOINT, rng.chance(50) ? 0 : 32'(rng.range(-70000, 70000)));
    write_setting(SERVO_SETPOINT_SLEW, rng.chance(50) ? 0 : 32'(rng.range(1, 5000)));
    lock = 32'(1) << rng.range(6, 14);
    write_setting(SERVO_LOCK_THRESHOLD, lock);
    write_setting(SERVO_UNLOCK_THRESHOLD, lock * 32'(rng.range(1, 4)));
    write_setting(SERVO_STEP_THRESHOLD, rng.chance(30) ? 32'hFFFF_FFFF : 32'(1) << rng.range(10, 31
                  ));
    write_setting(SERVO_COUNTS, {12'h0, 4'(rng.below(16)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))
                  });
    write_reg(SERVO_PRESET, 32'(rng.range(-100000, 100000)));
    write_reg(SERVO_DMTD_TIMEOUT, 32'(rng.range(200, 3000)));
    write_reg(SERVO_PULSE_TIMEOUT, 32'(rng.range(200, 3000)));
    write_reg(SERVO_FW_TIMEOUT, 32'(rng.range(200, 3000)));
  endtask

  // One update of a source from the plant
  task deliver(int source, bit from_plant);
    longint measure;
    bit refused;
    measure = plant.measure();
    if (!from_plant || rng.chance(2)) measure = rng.range(-(64'sd1 <<< 40), 64'sd1 <<< 40);
    case (source)
      SRC_DMTD:  dmtd_result(measure, rng.chance(90));
      SRC_PULSE: pulse_stamp(measure);
      default: begin
        if (model.source == SRC_FIRMWARE) begin
          if (rng.chance(1)) measure = rng.range(-(64'sd1 <<< 46), 64'sd1 <<< 46);
          write_reg(SERVO_FW_ERROR_LO, 32'(-measure));
          try_write(SERVO_FW_ERROR_HI, {16'h0, 16'((-measure) >>> 32)}, refused);
        end
      end
    endcase
  endtask

  // Closed loop on the DDMTD phase against the floating-point filter
  task test_response_dmtd();
    ServoFloatLoop floating;
    real gain;
    real drift;
    real kp;
    real ki;
    real tolerance;
    real worst;
    real float_error[$];
    real rtl_error[$];
    int kp_mant;
    int ki_mant;
    int interval;
    int pull_in;
    int total;
    bit [31:0] data;

    interval = 1030;
    pull_in = 250;
    total = 500;
    gain = 1.0e-9 * 65536.0;
    drift = 2.0e-6 * 65536.0;
    kp_mant = 9102;
    ki_mant = 5826;
    kp = real'(kp_mant) / 4096.0;
    ki = real'(ki_mant) / 65536.0;

    // Bound the quantization, from the impulse responses of the same loop
    tolerance = 2.0 * ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY, 0, 4000) +
        2.0 * ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY, 1, 4000) +
        ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY, 2, 4000) / 65536.0;
    $display("tts_servo.response_dmtd: tolerance %0.2f (2^-16 cycle) from the impulse responses",
             tolerance);

    gains(kp_mant, 12, ki_mant, 0);
    write_setting(SERVO_OUT_LIMIT, 32'h7FFF_FFFF);
    write_setting(SERVO_INT_LIMIT, 32'h7FFF_FFFF);
    write_setting(SERVO_SETPOINT_SLEW, 1024);
    write_reg(SERVO_DMTD_TIMEOUT, 32'hFFFF_FFFF);
    plant = new(1000.25, drift, gain, 0.0, 0.0, 1);
    floating = new(kp, ki, drift, gain, interval, LATENCY, 0, plant.phase, 0.0);
    floating.slew = 1024.0;
    start(SRC_DMTD);

    for (int n = 0; n < total; n++) begin
      if (n == pull_in) begin
        write_setting(SERVO_SETPOINT, 16384);
        floating.setpoint = 16384.0;
      end
      while (cycle % interval != 0) tick();
      if (n == 0) floating.phase = plant.phase;
      float_error.push_back(floating.update());
      dmtd_result(plant.measure());
      settle();
      read_reg(SERVO_ERROR, data);
      rtl_error.push_back(real'($signed(data)));
    end
    compare_response(rtl_error, float_error, tolerance, pull_in, 16384.0 * 0.02, worst);
    $display("tts_servo.response_dmtd: worst difference %0.2f of %0.2f over %0d updates", worst,
             tolerance, total);
    check(model.state != ST_IDLE, "loop stopped");
  endtask

  // Closed loop on firmware time errors with the rate actuator
  task test_response_rate();
    ServoFloatLoop floating;
    real gain;
    real drift;
    real kp;
    real ki;
    real tolerance;
    real worst;
    real float_error[$];
    real rtl_error[$];
    int kp_mant;
    int ki_mant;
    int interval;
    int disturb;
    int total;
    bit [31:0] data;

    interval = 1030;
    disturb = 250;
    total = 500;
    gain = 1.0 / 65536.0;
    drift = 1.0e-6 * 8.0 * 65536.0;
    kp_mant = 19546;
    ki_mant = 25020;
    kp = real'(kp_mant) / 2048.0;
    ki = real'(ki_mant) / 65536.0;

    // Firmware samples the error when it writes the low word, five cycles before the update
    tolerance = 2.0 * ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY + 5, 0, 4000) +
        2.0 * ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY + 5, 1, 4000) +
        ServoFloatLoop::impulse_sum(kp, ki, gain, interval, LATENCY + 5, 2, 4000) / 65536.0;
    $display("tts_servo.response_rate: tolerance %0.2f (2^-16 ns) from the impulse responses",
             tolerance);

    gains(kp_mant, 11, ki_mant, 0);
    write_setting(SERVO_OUT_LIMIT, 32'h7FFF_FFFF);
    write_setting(SERVO_INT_LIMIT, 32'h7FFF_FFFF);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    plant = new(20.0 * 65536.0 + 0.5, drift, 0.0, gain, 0.0, 1);
    floating = new(kp, ki, drift, gain, interval, LATENCY + 5, 1, plant.phase, 0.0);
    start(SRC_FIRMWARE, 1);

    for (int n = 0; n < total; n++) begin
      if (n == disturb) begin
        plant.phase += 10.0 * 65536.0;
        floating.phase += 10.0 * 65536.0;
      end
      while ((cycle + 1) % interval != 0) tick();
      if (n == 0) floating.phase = plant.phase;
      float_error.push_back(floating.update());
      fw_error(-plant.measure());
      settle();
      read_reg(SERVO_ERROR, data);
      rtl_error.push_back(real'($signed(data)));
    end
    compare_response(rtl_error, float_error, tolerance, disturb, 10.0 * 65536.0 * 0.02, worst);
    $display("tts_servo.response_rate: worst difference %0.2f of %0.2f over %0d updates", worst,
             tolerance, total);
  endtask

  // Point by point and settling after a step at update first
  task compare_response(real rtl[$], real floating_error[$], real tolerance, int first, real band,
                        output real worst);
    int  settle_rtl;
    int  settle_early;
    int  settle_late;
    real difference;
    worst = 0.0;
    foreach (rtl[n]) begin
      difference = rtl[n] - floating_error[n];
      if (difference < 0.0) difference = -difference;
      if (difference > worst) worst = difference;
      if (difference > tolerance) begin
        fail($sformatf("update %0d: error %0.1f, floating-point %0.1f", n, rtl[n], floating_error[n]
             ));
      end
    end
    settle_rtl   = settling(rtl, first, band);
    settle_early = settling(floating_error, first, band + tolerance);
    settle_late  = settling(floating_error, first, band - tolerance);
    $display("tts_servo.%s: settled within %0.0f after %0d updates, floating-point %0d to %0d",
             test_name, band, settle_rtl - first, settle_early - first, settle_late - first);
    check(settle_rtl >= settle_early && settle_rtl <= settle_late,
          "settling outside the floating-point bounds");
    check(settle_late < rtl.size() - 50, "no settling within the run");
  endtask

  // First update from which every error stays within the band
  function int settling(real errors_seen[$], int first, real band);
    int last_out;
    last_out = first - 1;
    for (int n = first; n < errors_seen.size(); n++) begin
      if (errors_seen[n] > band || errors_seen[n] < -band) last_out = n;
    end
    return last_out + 1;
  endfunction

  // Output timing, updates while busy and the update count
  task test_latency();
    longint strobe;
    bit refused;
    bit [31:0] data;

    gains(1, 0, 0, 0);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_PULSE_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_DMTD_TIMEOUT, 32'hFFFF_FFFF);
    for (int source = 0; source < 3; source++) begin
      $display("- latency of source %0d", source);
      write_setting(SERVO_SETPOINT, 12345);
      start(source);
      if (source == SRC_DMTD) dmtd_result(12345);
      run_cycles(30);
      dco_loads = 0;
      strobe = cycle;
      case (source)
        SRC_DMTD:  dmtd_result(12345 - 777);
        SRC_PULSE: pulse_stamp(-777);
        default: begin
          write_reg(SERVO_FW_ERROR_LO, 777);
          write_reg(SERVO_FW_ERROR_HI, 0);
          strobe = last_access + 1;
        end
      endcase
      while (vif.dco_valid !== 1'b1 && cycle < strobe + 40) tick();
      check(cycle - strobe == LATENCY, $sformatf(
            "output %0d cycles after the update", cycle - strobe));
      check(vif.dco_word == 777, $sformatf("DCO word %0d", vif.dco_word));
      stop(source);
    end

    $display("- updates while one is in flight");
    write_setting(SERVO_SETPOINT, 0);
    start(SRC_FIRMWARE);
    read_reg(SERVO_UPDATES, data);
    fw_error(100);
    for (int i = 0; i < COMMIT_STEP / 3; i++) begin
      try_write(SERVO_FW_ERROR_HI, 0, refused);
      check(refused, $sformatf(
            "firmware error accepted %0d cycles into an update",
            last_access - last_event[SRC_FIRMWARE]
            ));
    end
    try_write(SERVO_FW_ERROR_HI, 0, refused);
    check(!refused, "firmware error refused after the update");
    settle();
    expect_reg(SERVO_UPDATES, data + 2, "updates after refused writes");
    stop(SRC_FIRMWARE);
    start(SRC_DMTD);
    dmtd_result(0);
    settle();
    read_reg(SERVO_UPDATES, data);
    dmtd_result(500);
    for (int i = 0; i < 17; i++) dmtd_result(1000 + i);
    settle();
    expect_reg(SERVO_UPDATES, data + 1, "updates after results in flight");
    expect_reg(SERVO_ERROR, -500, "error of the first of close results");
    check(model.dropped == 17, $sformatf("%0d results dropped", model.dropped));
  endtask

  // Output and integrator limits with anti-windup
  task test_clamps();
    bit [31:0] data;
    gains(1, 0, 16384, 0);
    write_setting(SERVO_OUT_LIMIT, 1000);
    write_setting(SERVO_INT_LIMIT, 500);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    start(SRC_FIRMWARE);

    $display("- inside both limits");
    fw_update(400);
    expect_reg(SERVO_OUT, 500, "output");
    expect_reg(SERVO_INTEG, 100, "integrator");
    fw_update(400);
    expect_reg(SERVO_OUT, 600, "output");
    expect_reg(SERVO_INTEG, 200, "integrator");

    $display("- output clamped, integrator held");
    fw_update(4000);
    expect_reg(SERVO_OUT, 1000, "clamped output");
    expect_reg(SERVO_INTEG, 200, "integrator under the output clamp");
    check(vif.dco_word == 1000, "DCO word under the clamp");
    fw_update(-4000);
    expect_reg(SERVO_OUT, -1000, "negative clamp");
    expect_reg(SERVO_INTEG, 200, "integrator under the negative clamp");

    $display("- integrator limit");
    write_setting(SERVO_OUT_LIMIT, 32'h7FFF_FFFF);
    for (int i = 0; i < 3; i++) fw_update(1200);
    expect_reg(SERVO_INTEG, 500, "integrator at its limit");
    expect_reg(SERVO_OUT, 1700, "output with the integrator at its limit");
    for (int i = 0; i < 4; i++) fw_update(-1200);
    expect_reg(SERVO_INTEG, -500, "integrator at its negative limit");

    $display("- DCO word and error saturation");
    gains(1, 0, 0, 0);
    fw_update(64'sd1 <<< 30);
    expect_reg(SERVO_OUT, (1 << 30) - 500, "output past the DCO range");
    check(vif.dco_word == 24'h7F_FFFF, "DCO word not saturated high");
    fw_update(-(64'sd1 <<< 40));
    expect_reg(SERVO_ERROR, 32'h8000_0000, "error saturated low");
    check(vif.dco_word == 24'h80_0000, "DCO word not saturated low");
    fw_update(64'sd1 <<< 40);
    expect_reg(SERVO_ERROR, 32'h7FFF_FFFF, "error saturated high");
  endtask

  // One-time step of the time modes and its range
  task test_step();
    bit [31:0] data;
    longint second_scaled;
    int changes;

    in.second_next = 30'd1_000_000;
    second_scaled = 64'sd1_000_000 <<< 16;
    gains(1, 0, 0, 0);
    write_setting(SERVO_OUT_LIMIT, 32'h7FFF_FFFF);
    write_setting(SERVO_STEP_THRESHOLD, 1000 << 16);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_PULSE_TIMEOUT, 32'hFFFF_FFFF);
    start(SRC_FIRMWARE, 0, CTRL_STEP);

    $display("- below the threshold");
    fw_update(500 << 16);
    check(steps_seen == 0, "step below the threshold");
    expect_reg(SERVO_OUT, 500 << 16, "filter output");

    $display("- first error above the threshold");
    changes = dco_loads;
    fw_update(2000 << 16);
    check(steps_seen == 1 && last_step_offset == (2000 << 16), "no step of the error");
    check(events[EV_STEP] == 1, "no step interrupt");
    check(dco_loads == changes, "output loaded by a step");
    expect_reg(SERVO_OUT, 500 << 16, "output after the step");
    read_reg(SERVO_STATE, data);
    check((data & STATE_STEP_USED) != 0 && (data & STATE_STEP_RANGE) == 0, "step flags");

    $display("- no second step");
    fw_update(3000 << 16);
    check(steps_seen == 1, "second step");
    expect_reg(SERVO_OUT, 3000 << 16, "filter after the step");

    $display("- out of range");
    stop(SRC_FIRMWARE);
    start(SRC_FIRMWARE, 0, CTRL_STEP);
    expect_reg(SERVO_STATE, ST_TRACK, "flags cleared by a start");
    fw_update(second_scaled);
    check(steps_seen == 1, "step of an error out of range");
    read_reg(SERVO_STATE, data);
    check((data & STATE_STEP_USED) != 0 && (data & STATE_STEP_RANGE) != 0, "range flags");
    expect_reg(SERVO_ERROR, 32'h7FFF_FFFF, "filter runs on an error out of range");
    fw_update(-(5000 << 16));
    check(steps_seen == 1, "step after the range was used");

    $display("- largest negative step");
    stop(SRC_FIRMWARE);
    start(SRC_FIRMWARE, 0, CTRL_STEP);
    fw_update(-(second_scaled - 1));
    check(steps_seen == 2 && last_step_offset == -(second_scaled - 1), "negative step");

    $display("- pulse step and no step in holdover or with the DDMTD");
    stop(SRC_FIRMWARE);
    start(SRC_PULSE, 0, CTRL_STEP);
    pulse_stamp(3000 << 16);
    settle();
    check(steps_seen == 3 && last_step_offset == -(3000 << 16), "pulse step");
    stop(SRC_PULSE);
    // A good update in holdover, after a pulse timeout, with two more needed to resume
    write_setting(SERVO_COUNTS, 32'h0008_0308);
    write_reg(SERVO_PULSE_TIMEOUT, 100);
    start(SRC_PULSE, 0, CTRL_STEP);
    run_cycles(200);
    check(model.state == ST_HOLDOVER, "no holdover after the pulse timeout");
    pulse_stamp(3000 << 16);
    settle();
    check(steps_seen == 3 && model.state == ST_HOLDOVER, "step in holdover");
    stop(SRC_PULSE);
    start(SRC_DMTD, 0, CTRL_STEP);
    write_setting(SERVO_STEP_THRESHOLD, 0);
    dmtd_result(0);
    settle();
    write_setting(SERVO_SETPOINT, 30000);
    dmtd_result(-90000);
    settle();
    check(steps_seen == 3, "step in the DDMTD mode");

    $display("- second shortened while a step is in flight");
    stop(SRC_DMTD);
    write_setting(SERVO_STEP_THRESHOLD, 1000 << 16);
    start(SRC_FIRMWARE, 0, CTRL_STEP);
    fw_update(500 << 16);
    fw_error(900_000 << 16);
    run_cycles(last_event[SRC_FIRMWARE] + LATENCY - 1 - cycle);
    in.second_next = 30'd900_000;
    settle();
    check(steps_seen == 3, "step that no longer fits the second");
    read_reg(SERVO_STATE, data);
    check((data & STATE_STEP_USED) != 0 && (data & STATE_STEP_RANGE) != 0, "range flags");
    expect_reg(SERVO_OUT, 500 << 16, "output after a dropped step");
    fw_update(-(899_999 << 16));
    check(steps_seen == 3, "step after the range was used");
    in.second_next = 30'd1_000_000;
  endtask

  // Lock declare and lose thresholds, and the holdover average
  task test_lock();
    longint average;
    bit [31:0] data;
    int pattern[];

    gains(1, 0, 0, 0);
    write_setting(SERVO_LOCK_THRESHOLD, 100);
    write_setting(SERVO_UNLOCK_THRESHOLD, 300);
    write_setting(SERVO_COUNTS, 32'h0002_0203);
    write_reg(SERVO_PRESET, 40);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    start(SRC_FIRMWARE);
    average = 40 <<< 16;

    $display("- declare after three in a row");
    pattern = '{50, -100, 101, 100, -100};
    foreach (pattern[i]) begin
      fw_update(pattern[i]);
      check(model.state == ST_TRACK, $sformatf("locked after update %0d", i));
    end
    fw_update(100);
    check(model.state == ST_LOCKED && events[EV_LOCK_GAINED] == 1, "no lock after three");

    // The integrator holds the preset, so the output is the error plus 40
    $display("- hold between the thresholds, average in lock");
    pattern = '{250, -300, 77};
    foreach (pattern[i]) begin
      fw_update(pattern[i]);
      average = average + (((longint'(pattern[i] + 40) <<< 16) - average) >>> 2);
      check(model.state == ST_LOCKED, $sformatf("lost at %0d", pattern[i]));
    end
    expect_reg(SERVO_AVERAGE, 32'(average >>> 16), "holdover average");

    $display("- lose above the unlock threshold");
    fw_update(-301);
    check(model.state == ST_TRACK && events[EV_LOCK_LOST] == 1, "lock kept past the threshold");
    average = average + (((-64'sd261 <<< 16) - average) >>> 2);
    expect_reg(SERVO_AVERAGE, 32'(average >>> 16), "average after the unlocking update");
    fw_update(0);
    fw_update(0);
    check(model.state == ST_TRACK, "lock count kept across the loss");
    fw_update(0);
    check(model.state == ST_LOCKED && events[EV_LOCK_GAINED] == 2, "no second lock");
    check(events[EV_STATE] == 4, $sformatf("%0d state interrupts", events[EV_STATE]));
  endtask

  // Holdover entry on each fault of the selected source and exit after R good updates
  task test_holdover();
    for (int cause = 0; cause < 6; cause++) begin
      holdover_case(cause);
      core_reset();
    end
  endtask

  task lock_up(int source);
    gains(1, 1, 4096, 0);
    write_setting(SERVO_LOCK_THRESHOLD, 32'h7FFF_FFFF);
    write_setting(SERVO_UNLOCK_THRESHOLD, 32'hFFFF_FFFF);
    write_setting(SERVO_COUNTS, 32'h0001_0302);
    write_reg(SERVO_PRESET, 300);
    start(source);
    for (int i = 0; i < 6; i++) good_update(source, 1000 * (i + 1));
    check(model.state == ST_LOCKED, "not locked before the fault");
  endtask

  task good_update(int source, longint value);
    case (source)
      SRC_DMTD:  dmtd_result(value);
      SRC_PULSE: pulse_stamp(value);
      default:   fw_error(value);
    endcase
    settle();
  endtask

  task holdover_case(int cause);
    string names[6];
    int source;
    longint fault_cycle;
    bit [31:0] average;
    bit [31:0] data;

    names = '{
        "DDMTD lost",
        "DDMTD mismatch",
        "DDMTD timeout",
        "pulse timeout",
        "firmware timeout",
        "hold"
    };
    source = cause < 3 ? SRC_DMTD : (cause == 3 ? SRC_PULSE : (cause == 4 ? SRC_FIRMWARE :
                                                                   SRC_PULSE));
    $display("- holdover on %s", names[cause]);
    clear_counts();
    write_reg(SERVO_DMTD_TIMEOUT, 3000);
    write_reg(SERVO_PULSE_TIMEOUT, 3000);
    write_reg(SERVO_FW_TIMEOUT, 3000);
    lock_up(source);
    read_reg(SERVO_AVERAGE, average);

    // Raise the fault
    case (cause)
      0: in.dmtd_lost = 1;
      1: in.dmtd_mismatch = 1;
      5: write_reg(SERVO_CTRL, 32'(source) | CTRL_RUN | CTRL_HOLD);
      default: ;
    endcase
    fault_cycle = cause == 5 ? last_access + 1 : cycle;
    while (events[EV_HOLD_ENTERED] == 0 && cycle < fault_cycle + 4000) tick();
    case (cause)
      0, 1, 5:
      check(cycle == fault_cycle + 1, $sformatf(
            "entry %0d cycles after the fault", cycle - fault_cycle));
      default: begin
        check(cycle == last_event[source] + 3000 + 1, $sformatf(
              "entry %0d cycles after the last event", cycle - last_event[source]));
      end
    endcase
    check(model.state == ST_HOLDOVER, "no holdover");
    run_cycles(2);
    expect_reg(SERVO_OUT, average, "holdover output");
    check(vif.dco_word == 24'(average), "DCO word in holdover");
    check(events[EV_HOLD_ENTERED] == 1 && events[EV_LOCK_LOST] == 1, "entry interrupts");

    // Updates while the fault lasts do not count
    if (cause <= 1 || cause == 5) begin
      for (int i = 0; i < 4; i++) good_update(source, 500);
      check(model.state == ST_HOLDOVER, "left holdover while the fault lasted");
    end

    // Clear it, break the count once, then resume
    in.dmtd_lost = 0;
    in.dmtd_mismatch = 0;
    if (cause == 5) write_reg(SERVO_CTRL, 32'(source) | CTRL_RUN);
    good_update(source, 700);
    good_update(source, 700);
    if (source == SRC_DMTD) begin
      in.dmtd_lost = 1;
      tick();
      in.dmtd_lost = 0;
    end else begin
      write_reg(SERVO_CTRL, 32'(source) | CTRL_RUN | CTRL_HOLD);
      write_reg(SERVO_CTRL, 32'(source) | CTRL_RUN);
    end
    good_update(source, 700);
    good_update(source, 700);
    check(model.state == ST_HOLDOVER, "resumed without three good updates in a row");
    good_update(source, 700);
    check(model.state == ST_TRACK, "no resume after three good updates");
    check(events[EV_HOLD_LEFT] == 1, "no interrupt on leaving holdover");
    expect_reg(SERVO_INTEG, average, "integrator after the resume");
    expect_reg(SERVO_OUT, average, "output after the resume");
    if (source == SRC_DMTD) begin
      good_update(source, 123456);
      expect_reg(SERVO_ERROR, 0, "target not aligned after the resume");
    end
    check(events[EV_STATE] == 4, $sformatf("%0d state interrupts", events[EV_STATE]));
    stop(source);
  endtask

  // Faults of the sources that are not selected
  task test_holdover_other();
    bit [31:0] data;
    write_reg(SERVO_DMTD_TIMEOUT, 2000);
    write_reg(SERVO_PULSE_TIMEOUT, 2000);
    write_reg(SERVO_FW_TIMEOUT, 2000);

    $display("- pulse mode with the DDMTD stopped and no firmware");
    lock_up(SRC_PULSE);
    in.dmtd_lost = 1;
    for (int i = 0; i < 8; i++) begin
      if (i == 3) in.dmtd_mismatch = 1;
      run_cycles(900);
      pulse_stamp(0);
    end
    read_reg(SERVO_STATE, data);
    check(data[1:0] == ST_LOCKED, "pulse mode left lock on other faults");
    check(
        (data & (STATE_DMTD_FAULT | STATE_FW_FAULT)) == (STATE_DMTD_FAULT | STATE_FW_FAULT) &&
          (data & STATE_PULSE_FAULT) == 0,
        $sformatf("fault bits 0x%08h", data));
    check(events[EV_HOLD_ENTERED] == 0, "holdover entered");
    in.dmtd_lost = 0;
    in.dmtd_mismatch = 0;
    stop(SRC_PULSE);

    $display("- DDMTD mode without pulses or firmware");
    clear_counts();
    lock_up(SRC_DMTD);
    for (int i = 0; i < 10; i++) begin
      run_cycles(900);
      dmtd_result(0);
    end
    read_reg(SERVO_STATE, data);
    check(data[1:0] == ST_LOCKED, "DDMTD mode left lock on other faults");
    check((data & (STATE_PULSE_FAULT | STATE_FW_FAULT)) == (STATE_PULSE_FAULT | STATE_FW_FAULT),
          "pulse and firmware faults not shown");
    check(events[EV_PULSE_MISSING] == 1, "no pulse missing interrupt");
    check(events[EV_HOLD_ENTERED] == 0, "holdover entered");
    stop(SRC_DMTD);

    $display("- firmware mode without pulses or DDMTD");
    clear_counts();
    lock_up(SRC_FIRMWARE);
    in.dmtd_lost = 1;
    for (int i = 0; i < 10; i++) begin
      run_cycles(900);
      fw_error(0);
    end
    read_reg(SERVO_STATE, data);
    check(data[1:0] == ST_LOCKED, "firmware mode left lock on other faults");
    check((data & (STATE_PULSE_FAULT | STATE_DMTD_FAULT)) == (STATE_PULSE_FAULT | STATE_DMTD_FAULT),
          "pulse and DDMTD faults not shown");
    check(events[EV_HOLD_ENTERED] == 0, "holdover entered");
  endtask

  // Mode changes only through IDLE
  task test_mode_change();
    bit refused;
    bit [31:0] data;
    write_reg(SERVO_PULSE_TIMEOUT, 32'hFFFF_FFFF);
    start(SRC_PULSE);
    for (int source = 0; source < 4; source++) begin
      for (int rate = 0; rate < 2; rate++) begin
        try_write(SERVO_CTRL, 32'(source) | (rate ? CTRL_RATE : 0) | CTRL_RUN, refused);
        check(refused == (source != SRC_PULSE || rate != 0), $sformatf(
              "change to source %0d rate %0d while running", source, rate));
        try_write(SERVO_CTRL, 32'(source) | (rate ? CTRL_RATE : 0), refused);
        check(refused == (source != SRC_PULSE || rate != 0), $sformatf(
              "stop with source %0d rate %0d", source, rate));
        if (!refused) start(SRC_PULSE);
      end
    end
    expect_reg(SERVO_CTRL, SRC_PULSE | CTRL_RUN, "control after refused changes");
    check(model.state == ST_TRACK, "state after refused changes");
    write_reg(SERVO_CTRL, SRC_PULSE | CTRL_RUN | CTRL_HOLD);
    run_cycles(2);
    try_write(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN | CTRL_HOLD, refused);
    check(refused, "change accepted in holdover");
    write_reg(SERVO_CTRL, SRC_PULSE);
    write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RATE);
    write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RATE | CTRL_RUN);
    check(vif.rate_enable === 1'b1, "rate actuator not enabled");
    try_write(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN, refused);
    check(refused, "actuator change accepted while running");
    try_write(SERVO_CTRL, 32'h3, refused);
    check(refused, "source 3 accepted");
    write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RATE);
    check(vif.rate_enable === 1'b0, "rate actuator enabled in IDLE");
    write_reg(SERVO_CTRL, SRC_DMTD);
    expect_reg(SERVO_CTRL, SRC_DMTD, "control after a change in IDLE");
    check(events[EV_STATE] == 7, $sformatf("%0d state interrupts", events[EV_STATE]));

    $display("- a start that selects the DCO actuator loads the preset");
    write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RATE);
    write_reg(SERVO_PRESET, 32'h1234);
    dco_loads = 0;
    write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN);
    tick();
    check(dco_loads == 1 && vif.dco_word == 24'h1234, $sformatf(
          "%0d DCO loads, word 0x%06h after the start", dco_loads, vif.dco_word));
    stop(SRC_FIRMWARE);
  endtask

  // Exact timeout cycles and one pulse missing interrupt per gap
  task test_timeouts();
    bit [31:0] data;

    timeout_case(SRC_DMTD, SERVO_DMTD_TIMEOUT, 700, 8);
    timeout_case(SRC_PULSE, SERVO_PULSE_TIMEOUT, 900, 9);
    timeout_case(SRC_FIRMWARE, SERVO_FW_TIMEOUT, 1100, 10);

    write_reg(SERVO_DMTD_TIMEOUT, 700);
    write_reg(SERVO_PULSE_TIMEOUT, 900);
    start(SRC_FIRMWARE);
    clear_counts();
    $display("- a pulse restarts its timeout, one interrupt per gap");
    pulse_stamp(0);
    run_cycles(850);
    pulse_stamp(0);
    run_cycles(850);
    check(events[EV_PULSE_MISSING] == 0, "interrupt inside the timeout");
    run_cycles(200);
    check(events[EV_PULSE_MISSING] == 1, "no interrupt for the gap");
    run_cycles(3000);
    check(events[EV_PULSE_MISSING] == 1, "more than one interrupt per gap");

    $display("- a timeout written shorter than the gap");
    dmtd_result(0, 0);
    run_cycles(100);
    write_reg(SERVO_DMTD_TIMEOUT, 50);
    read_reg(SERVO_STATE, data);
    check(data[8], "shorter timeout not applied at once");
    dmtd_result(0, 0);
    read_reg(SERVO_STATE, data);
    check(!data[8], "result did not restart the timeout");

    $display("- a pulse in the timeout's own cycle");
    stop(SRC_FIRMWARE);
    write_reg(SERVO_PULSE_TIMEOUT, 500);
    start(SRC_PULSE);
    clear_counts();
    for (int i = 0; i < 4; i++) begin
      pulse_stamp(0);
      run_cycles(499);
    end
    check(events[EV_PULSE_MISSING] == 0 && model.state == ST_TRACK,
          "pulse at the timeout counted as missing");
    run_cycles(1);
    pulse_stamp(0);
    check(events[EV_PULSE_MISSING] == 1 && model.state == ST_HOLDOVER,
          "pulse one cycle late not missing");
  endtask

  // One timeout: the entry into holdover in its own mode, and its fault bit around the timeout
  task timeout_case(int source, bit [11:0] address, int timeout, int fault_bit);
    longint started;
    bit [31:0] data;

    $display("- timeout of source %0d", source);
    write_reg(SERVO_DMTD_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_PULSE_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(address, timeout);
    clear_counts();
    start(source);
    started = last_access + 1;
    while (events[EV_HOLD_ENTERED] == 0 && cycle < started + timeout + 100) tick();
    check(cycle == started + timeout + 1, $sformatf(
          "holdover %0d cycles after the start", cycle - started));
    if (source == SRC_PULSE) begin
      check(events[EV_PULSE_MISSING] == 1, "no pulse missing interrupt");
      check(pulse_missing_cycle == started + timeout, $sformatf(
            "pulse missing %0d cycles after the start", pulse_missing_cycle - started));
    end
    stop(source);

    for (int offset = -1; offset <= 0; offset++) begin
      start((source + 1) % 3);
      started = last_access + 1;
      run_cycles(started + timeout + offset - cycle - 1);
      read_reg(SERVO_STATE, data);
      check(data[fault_bit] == (offset == 0), $sformatf(
            "fault bit %0d at %0d cycles: %0b", fault_bit, timeout + offset, data[fault_bit]));
      stop((source + 1) % 3);
    end
  endtask

  // Core reset at every step of an update
  task test_reset_mid_update();
    bit [31:0] data;

    $display("- a reset in the cycle of a DCO load");
    write_reg(SERVO_PRESET, 99);
    dco_loads = 0;
    core_reset(2);
    check(dco_loads == 0, "DCO valid in a reset cycle");
    for (int at = 0; at <= LATENCY; at++) begin
      gains(3, 1, 5000, 2);
      write_reg(SERVO_PRESET, 77);
      write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
      start(SRC_FIRMWARE);
      fw_update(1000);
      fw_error(4000);
      run_cycles(at);
      core_reset(1 + at % 3);
      check(vif.dco_word == 0 && vif.rate == 0, "outputs after reset");
      write_reg(SERVO_KP, 32'h0000_0001);
      expect_reg(SERVO_UPDATES, 0, "update count after reset");
      expect_reg(SERVO_INTEG, 0, "integrator after reset");
      expect_reg(SERVO_OUT_LIMIT, 32'h007F_FFFF, "limit after reset");
      write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);
      start(SRC_FIRMWARE);
      fw_update(-250);
      expect_reg(SERVO_OUT, -250, "first update after reset");
      stop(SRC_FIRMWARE);
    end
  endtask
  // Error formation at its boundaries
  task test_error_forms();
    longint half;
    bit [31:0] data;

    gains(0, 0, 0, 0);
    write_reg(SERVO_DMTD_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_PULSE_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);

    $display("- pulse time error at half a second");
    in.second_next = 30'd1000;
    half = 1000 <<< 15;
    start(SRC_PULSE);
    pulse_error(half - 1, -(half - 1));
    pulse_error(half, half);
    pulse_error(0, 0);
    pulse_error(2 * half - 1, 1);
    stop(SRC_PULSE);

    $display("- firmware error sign");
    write_setting(SERVO_STEP_THRESHOLD, 0);
    start(SRC_FIRMWARE, 0, CTRL_STEP);
    write_reg(SERVO_FW_ERROR_LO, 32'hFFFF_0000);
    write_reg(SERVO_FW_ERROR_HI, 32'h0000_FFFF);
    settle();
    expect_reg(SERVO_ERROR, 32'hFFFF_0000, "firmware error");
    check(steps_seen == 1 && last_step_offset == -65536, "step offset of a negative error");
    stop(SRC_FIRMWARE);

    $display("- target alignment rounding");
    dmtd_pair(32767, 32767, -32767);
    dmtd_pair(32768, 32768, 32768);
    dmtd_pair(-32768, -32768, 32768);
    dmtd_pair(-32769, -32769, -32767);
    write_setting(SERVO_SETPOINT, 1000);
    dmtd_pair(33767, 33767, -32767);
    write_setting(SERVO_SETPOINT, 0);

    $display("- target through the 48-bit wrap");
    dmtd_pair((64'sd1 <<< 47) - 10, -(64'sd1 <<< 47) + 5, -5);

    $display("- setpoint slew");
    start(SRC_DMTD);
    dmtd_result(0);
    settle();
    write_setting(SERVO_SETPOINT_SLEW, 1000);
    write_setting(SERVO_SETPOINT, 1000);
    dmtd_error(0, 1000);
    write_setting(SERVO_SETPOINT, 3001);
    dmtd_error(0, 2000);
    dmtd_error(0, 3000);
    dmtd_error(0, 3001);
    write_setting(SERVO_SETPOINT, -1);
    dmtd_error(0, 2001);
    stop(SRC_DMTD);
  endtask

  task pulse_error(longint time_error, longint expected);
    pulse_stamp(time_error);
    settle();
    expect_reg(SERVO_ERROR, 32'(expected), $sformatf("pulse at %0d", time_error));
  endtask

  task dmtd_error(longint average, longint expected);
    dmtd_result(average);
    settle();
    expect_reg(SERVO_ERROR, 32'(expected), $sformatf("result %0d", average));
  endtask

  // Align on one result and check the error of the next
  task dmtd_pair(longint first, longint second, longint expected);
    start(SRC_DMTD);
    dmtd_error(first, 0);
    dmtd_error(second, expected);
    stop(SRC_DMTD);
  endtask

  // Updates in flight when the state changes, a fault appears or the servo stops
  task test_cancel();
    bit [31:0] updates;
    bit [31:0] average;

    gains(1, 0, 0, 0);
    write_reg(SERVO_PRESET, 5);
    write_setting(SERVO_LOCK_THRESHOLD, 32'hFFFF_FFFF);
    write_setting(SERVO_UNLOCK_THRESHOLD, 32'hFFFF_FFFF);
    write_setting(SERVO_COUNTS, 32'h0000_0202);
    write_reg(SERVO_DMTD_TIMEOUT, 32'hFFFF_FFFF);
    write_reg(SERVO_FW_TIMEOUT, 32'hFFFF_FFFF);

    for (int at = 1; at <= COMMIT_STEP; at++) begin
      $display("- hold, stop and a short fault %0d cycles into an update", at);
      start(SRC_FIRMWARE);
      fw_update(100);
      read_reg(SERVO_UPDATES, updates);
      read_reg(SERVO_AVERAGE, average);
      fw_error(900);
      run_cycles(at - 3 < 0 ? 0 : at - 3);
      write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN | CTRL_HOLD);
      settle();
      run_cycles(2);
      expect_reg(SERVO_UPDATES, updates, "update committed after hold");
      expect_reg(SERVO_OUT, average, "output after hold");
      write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN);

      // A good update cut by hold does not count toward the resume
      fw_error(100);
      run_cycles(at - 2 < 0 ? 0 : at - 2);
      write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN | CTRL_HOLD);
      write_reg(SERVO_CTRL, SRC_FIRMWARE | CTRL_RUN);
      settle();
      fw_update(100);
      check(model.state == ST_HOLDOVER, "resumed on a cut update");
      fw_update(100);
      check(model.state == ST_TRACK, "no resume after two good updates");

      fw_error(-700);
      run_cycles(at - 2 < 0 ? 0 : at - 2);
      stop(SRC_FIRMWARE);
      settle();
      expect_reg(SERVO_OUT, 5, "output after a stop in flight");

      // A short DDMTD fault in flight
      start(SRC_DMTD);
      dmtd_result(0);
      settle();
      read_reg(SERVO_UPDATES, updates);
      dmtd_result(400);
      run_cycles(at - 1);
      in.dmtd_lost = 1;
      tick();
      in.dmtd_lost = 0;
      settle();
      check(model.state == ST_HOLDOVER, "no holdover on a short fault");
      expect_reg(SERVO_UPDATES, updates, "update committed through a fault");
      dmtd_result(0);
      run_cycles(at - 1);
      in.dmtd_mismatch = 1;
      tick();
      in.dmtd_mismatch = 0;
      settle();
      dmtd_result(0);
      settle();
      check(model.state == ST_HOLDOVER, "resumed on an update cut by a fault");
      dmtd_result(0);
      settle();
      check(model.state == ST_TRACK, "no resume after two good results");
      stop(SRC_DMTD);
    end
  endtask
endclass
