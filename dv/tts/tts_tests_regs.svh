// Register tests, included in TtsTest

// Write that the specification refuses
task expect_refused(bit [11:0] address, bit [31:0] data, string why, bit [3:0] strobe = 4'hF);
  bit error;
  fw.write(address, data, error, strobe);
  check(error, $sformatf("%s: write 0x%08h to %s accepted", why, data, reg_name(address)));
endtask

// Write that the specification accepts
task expect_accepted(bit [11:0] address, bit [31:0] data, string why);
  bit error;
  fw.write(address, data, error);
  check(!error, $sformatf("%s: write 0x%08h to %s refused", why, data, reg_name(address)));
endtask

// Compare a read with a value where the model does not know the register
task expect_read(bit [11:0] address, bit [31:0] expected, bit [31:0] mask, string why);
  bit [31:0] value;
  fw.get(address, value);
  check((value & mask) == (expected & mask), $sformatf(
        "%s: %s reads 0x%08h, expected 0x%08h", why, reg_name(address), value, expected & mask));
endtask

// Reset values of every register
task test_reg_reset();
  bit [31:0] value;
  bring_up();
  check(vif.tod_valid === 1'b0 && vif.pps === 1'b0 && vif.irq === 1'b0, "outputs after reset");
  check(vif.dco_word === 24'h0, $sformatf(
        "o_dco_word 0x%06h after reset, SERVO_PRESET is 0", vif.dco_word));
  foreach (REG_TABLE[i]) begin
    fw.get(REG_TABLE[i].address, value);
    if (model.knows(REG_TABLE[i].address)) continue;
    check(value == REG_TABLE[i].reset, $sformatf(
          "%s reads 0x%08h after reset, expected 0x%08h",
          reg_name(
              REG_TABLE[i].address
          ),
          value,
          REG_TABLE[i].reset
          ));
    if (REG_TABLE[i].address == SERVO_STATE)
      figure($sformatf("SERVO_STATE after reset 0x%08h", value));
  end
  figure($sformatf("%0d registers read after reset", NUM_REGS));
endtask

// Random values written to every read-write register and read back
task test_reg_readback();
  bit [31:0] value;
  bit error;
  int written;
  bring_up();
  written = 0;
  for (int round = 0; round < 4; round++)
    foreach (REG_TABLE[i]) begin
      if (REG_TABLE[i].access != ACCESS_RW) continue;
      value = 32'(rng.next64());
      case (REG_TABLE[i].address)
        SERVO_CTRL: value[5:4] = 2'b00;
        DMTD_CTRL: value[0] = 1'b0;
        TOD_SECOND: value[29:0] = 30'(rng.range(1000, 1_000_000_000));
        TOD_INCR_NS: value[3:0] = 4'(rng.range(round == 0 ? 0 : 1, 15));
        default: ;
      endcase
      fw.write(REG_TABLE[i].address, value, error);
      if (!error) begin
        bit [31:0] stored;
        fw.get(REG_TABLE[i].address, stored);
        check(
            stored == (value & REG_TABLE[i].mask), $sformatf(
            "%s reads 0x%08h after a write of 0x%08h", reg_name(REG_TABLE[i].address), stored, value
            ));
      end
      written++;
    end

  // Each averaging length in DMTD_CTRL, written while the DDMTD is disabled
  for (int m = 0; m <= 8; m++) begin
    bit [31:0] stored;
    value = {8'h0, 8'd8, 4'(m), 3'h0, 5'd10, 4'h0};
    fw.write(DMTD_CTRL, value, error);
    check(!error, $sformatf("DMTD_CTRL 0x%08h with M = %0d refused", value, m));
    fw.get(DMTD_CTRL, stored);
    check(stored == value, $sformatf("DMTD_CTRL reads 0x%08h after a write of 0x%08h", stored, value
          ));
  end

  // Write-only and write-one-to-clear registers read as the model says
  fw.write(INT_STATUS, 32'hFFFF_FFFF, error);
  expect_read(INT_STATUS, 0, 32'hFFFF_C000, "unused INT_STATUS bits");
  fw.get(TOD_COMMIT, value);
  fw.get(TOD_SLEW_COMMIT, value);
  figure($sformatf("%0d writes read back", written));
endtask

// Every refusal rule, each followed by reads that show nothing changed
task test_reg_refusal();
  bit [11:0] holes[$];
  bit [31:0] value;
  bit error;
  bring_up();

  // Unmapped addresses, reads and writes
  holes = '{
      12'h00C,
      12'h01C,
      12'h0FC,
      12'h14C,
      12'h16C,
      12'h1FC,
      12'h22C,
      12'h2FC,
      12'h35C,
      12'h3FC,
      12'h424,
      12'h4FC,
      12'h500,
      12'h800,
      12'hFFC
  };
  repeat (8) holes.push_back(12'(rng.range(12'h500, 12'hFFF)));
  foreach (holes[i]) begin
    fw.read(holes[i], value, error);
    check(error && value == 0, $sformatf(
          "read of unmapped 0x%03h: error %b data 0x%08h", holes[i], error, value));
    expect_refused(holes[i], 32'hFFFF_FFFF, "unmapped");
  end

  // The two low address bits are ignored
  fw.write(SCRATCH | 12'h3, 32'hA5A5_0001, error);
  check(!error, "SCRATCH written at an unaligned address refused");
  fw.get(SCRATCH | 12'h2, value);

  // Read-only registers
  foreach (REG_TABLE[i])
    if (REG_TABLE[i].access == ACCESS_R)
      expect_refused(REG_TABLE[i].address, 32'h0000_0001, "read only");

  // Partial strobes
  for (int strobe = 0; strobe < 15; strobe++)
    expect_refused(SCRATCH, 32'h1234_5678, "strobes", 4'(strobe));
  expect_refused(TOD_INCR_NS, 32'h9, "strobes", 4'b0001);
  fw.get(SCRATCH, value);
  fw.get(TOD_INCR_NS, value);

  // Time of day values and commands
  expect_refused(TOD_INCR_NS, 32'h0, "increment of 0 ns");
  expect_refused(TOD_INCR_NS, 32'h10, "increment of 0 ns in bits 3:0");
  expect_refused(TOD_SECOND, 32'd999, "second below 1000");
  expect_refused(TOD_SECOND, 32'd1_000_000_001, "second above 10^9");
  expect_refused(TOD_SECOND, 32'h0, "second of 0");
  expect_accepted(TOD_SECOND, 32'd1000, "second of 1000");
  expect_accepted(TOD_SECOND, 32'd1_000_000_000, "second of 10^9");
  expect_refused(TOD_COMMIT, 32'h0, "commit with no command");
  expect_refused(TOD_COMMIT, 32'h3, "commit with both commands");
  fw.set(TOD_SHADOW_NS, 32'd1_000_000_000);
  expect_refused(TOD_COMMIT, 32'h1, "set with the shadow at S");
  expect_refused(TOD_COMMIT, 32'h2, "step with the shadow at S");
  fw.set(TOD_SHADOW_NS, 32'd999_999_999);
  expect_accepted(TOD_COMMIT, 32'h1, "set with the shadow below S");
  fw.set(TOD_SHADOW_NS, 32'd5);
  fw.set(TOD_SHADOW_SEC_LO, 32'h0);
  expect_refused(PPS_WIDTH, 32'h0, "PPS width of 0");

  // Slew commands
  expect_refused(TOD_SLEW_COMMIT, 32'h3, "slew start and cancel");
  fw.set(TOD_SLEW_LO, 32'd6553600);
  fw.set(TOD_SLEW_HI, 32'h0);
  fw.set(TOD_SLEW_RATE, 32'h0);
  expect_refused(TOD_SLEW_COMMIT, 32'h1, "slew at rate 0");
  expect_accepted(TOD_SLEW_COMMIT, 32'h0, "slew command with neither bit");
  fw.set(TOD_INCR_NS, 32'h1);
  fw.set(TOD_INCR_FRAC, 32'hFFFF_FFFC);
  fw.set(TOD_SLEW_RATE, 32'hFFFF_FFFF);
  expect_refused(TOD_SLEW_COMMIT, 32'h1, "slew rate above half the increment");
  fw.set(TOD_SLEW_RATE, 32'hFFFF_FFFE);
  expect_accepted(TOD_SLEW_COMMIT, 32'h1, "slew rate of half the increment");
  expect_refused(TOD_SLEW_COMMIT, 32'h1, "slew start while a slew runs");
  expect_refused(TOD_COMMIT, 32'h2, "step while a slew runs");
  expect_refused(TOD_COMMIT, 32'h1, "set while a slew runs");
  expect_accepted(TOD_SLEW_COMMIT, 32'h2, "slew cancel");
  expect_accepted(TOD_COMMIT, 32'h2, "step after a cancel");
  fw.set(TOD_INCR_NS, 32'h8);
  fw.set(TOD_INCR_FRAC, 32'h0);

  // Timestamp threshold
  expect_refused(TS_CTRL, 32'h0000_0007, "threshold 0");
  expect_refused(TS_CTRL, 32'h0000_1100, "threshold 17");
  expect_refused(TS_CTRL, 32'h0000_1F00, "threshold 31");
  expect_accepted(TS_CTRL, 32'h0000_1000, "threshold 16");
  expect_accepted(TS_CTRL, 32'h0000_0100, "threshold 1");

  // Servo control, counts and the firmware error
  expect_refused(SERVO_CTRL, 32'h3, "source 3");
  expect_refused(SERVO_COUNTS, 32'h0008_0800, "lock count 0");
  expect_refused(SERVO_COUNTS, 32'h0008_0008, "resume count 0");
  expect_refused(SERVO_FW_ERROR_HI, 32'h0, "firmware error with the DDMTD source");
  expect_accepted(SERVO_CTRL, 32'h0000_0001, "pulse source in IDLE");
  expect_refused(SERVO_FW_ERROR_HI, 32'h0, "firmware error with the pulse source");
  expect_accepted(SERVO_CTRL, 32'h0000_0002, "firmware source in IDLE");
  expect_accepted(SERVO_FW_ERROR_HI, 32'h0, "firmware error with the firmware source in IDLE");
  fw.set(SERVO_FW_TIMEOUT, 32'd100_000);
  expect_accepted(SERVO_CTRL, 32'h0000_0012, "run");
  expect_refused(SERVO_CTRL, 32'h0000_0011, "source change while running");
  expect_refused(SERVO_CTRL, 32'h0000_0016, "actuator change while running");
  expect_refused(SERVO_CTRL, 32'h0000_0001, "source change with the stop");
  expect_accepted(SERVO_CTRL, 32'h0000_0032, "hold while running");
  expect_accepted(SERVO_CTRL, 32'h0000_0002, "stop");
  expect_accepted(SERVO_CTRL, 32'h0000_0004, "source and actuator change in IDLE");

  // DDMTD configuration
  expect_refused(DMTD_CTRL, 32'h0004_0090, "K of 9");
  expect_refused(DMTD_CTRL, 32'h0004_0110, "K of 17");
  expect_refused(DMTD_CTRL, 32'h0004_90A0, "M of 9");
  expect_refused(DMTD_CTRL, 32'h0000_00A0, "glitch of 0");
  expect_accepted(DMTD_CTRL, 32'h0004_0100, "K of 16");
  expect_accepted(DMTD_CTRL, 32'h0008_80B0, "K 11, M 8, glitch 8");
  expect_refused(DMTD_CTRL, 32'h0008_80A1, "K change in the enabling write");
  expect_accepted(DMTD_CTRL, 32'h0008_80B1, "enable");
  expect_refused(DMTD_CTRL, 32'h0008_80A1, "K change while enabled");
  expect_refused(DMTD_CTRL, 32'h0008_70B1, "M change while enabled");
  expect_refused(DMTD_CTRL, 32'h0009_80B1, "glitch change while enabled");
  expect_refused(DMTD_CTRL, 32'h0008_80A0, "K change in the disabling write");
  expect_accepted(DMTD_CTRL, 32'h0008_80B0, "disable");
  expect_accepted(DMTD_CTRL, 32'h0004_00A0, "K change while disabled");

  // Nothing above changed a register that the model does not expect
  foreach (REG_TABLE[i])
    if (REG_TABLE[i].access == ACCESS_RW || REG_TABLE[i].address == TOD_NS)
      fw.get(REG_TABLE[i].address, value);
  figure($sformatf("%0d refusals seen", model.refused_count));
endtask

// Wide values: reads low word first with holding copies, and committed shadows
task test_reg_wide();
  tod_t t;
  bit [31:0] value;
  bit [19:0] residual;
  bit [47:0] seconds;
  bit error;
  bring_up();

  // Set near the end of a second, then read the time with the holding words read late
  set_time(48'h1234_5678_9ABC, 30'd999_999_000, 16'hBEEF);
  wait_cycles(3);
  check(vif.tod_valid === 1'b1, "o_tod_valid after a set");
  fw.get(TOD_NS, value);
  wait_cycles(200);
  fw.get(TOD_SEC_LO, value);
  fw.get(TOD_FRAC, value);
  fw.get(TOD_SEC_HI, value);
  fw.read_time(t);

  // Steps with a negative second count and with a carry
  t.sec  = 48'hFFFF_FFFF_FFFF;
  t.ns   = 30'd999_999_999;
  t.frac = 32'hFFFF_0000;
  fw.commit_time(t, 2'b10, error);
  check(!error, "step of -1 ns refused");
  wait_cycles(5);
  fw.read_time(t);
  t.sec  = 48'h2;
  t.ns   = 30'd999_999_990;
  t.frac = 32'h8000_0000;
  fw.commit_time(t, 2'b10, error);
  check(!error, "step of 2 s refused");
  wait_cycles(5);
  fw.read_time(t);

  // The PPS residual copies the edge's seconds, and the copy holds over later edges
  set_time(48'd5, 30'd0);
  wait_cycles(4);
  fw.set(TOD_SECOND, 32'd1000);
  fw.set(TOD_INCR_FRAC, 32'h2345_6789);
  fw.set(PPS_WIDTH, 32'd4);
  fw.set(PPS_CTRL, 32'h1);
  wait_cycles(300);
  fw.get(PPS_RESIDUAL, value);
  wait_cycles(300);
  fw.get(PPS_SEC_LO, value);
  fw.get(PPS_SEC_HI, value);
  fw.read_pps(residual, seconds);

  // A slew offset written in two words
  fw.start_slew(-48'sd655_360_000, 32'h0100_0000, error);
  check(!error, "slew start refused");
  repeat (4) begin
    fw.get(TOD_SLEW_REMAIN, value);
    wait_cycles(50);
  end
  fw.set(TOD_SLEW_COMMIT, 32'h2);

  // The firmware error takes effect with its high word only
  configure_servo(2, 0, 1, 0, 0, 0, 0, 0, 8, 8, 8);
  fw.set(SERVO_FW_TIMEOUT, 32'd1_000_000);
  servo_control(1);
  fw.set(SERVO_FW_ERROR_LO, 32'h0000_1234);
  wait_cycles(100);
  expect_read(SERVO_UPDATES, 0, 32'hFFFF_FFFF, "updates after the low word alone");
  fw.set(SERVO_FW_ERROR_HI, 32'h0000_0001);
  wait_cycles(100);
  expect_read(SERVO_UPDATES, 1, 32'hFFFF_FFFF, "updates after the high word");
  expect_read(SERVO_ERROR, 32'h7FFF_FFFF, 32'hFFFF_FFFF, "error of 2^32 + 0x1234 saturated");
  fw.set(SERVO_FW_ERROR_LO, 32'hFFFF_FF00);
  fw.set(SERVO_FW_ERROR_HI, 32'h0000_FFFF);
  wait_cycles(100);
  expect_read(SERVO_ERROR, 32'hFFFF_FF00, 32'hFFFF_FFFF, "error of -256");

  // DDMTD average words read without error
  enable_dmtd(DEFAULT_K, 2, DEFAULT_GLITCH);
  wait_cycles(6000);
  begin
    longint average;
    fw.read_average(average);
    figure($sformatf("DDMTD average %0d", average));
  end
endtask

// FIFO: empty pop, overflow, loss counts, sequence numbers and the threshold
task test_fifo();
  bit [31:0] value;
  stamp_t stamp;
  bit valid;
  bring_up();
  fw.pop_on_ready = 0;

  // An empty pop returns zero in every word and is not refused
  expect_read(TS_POP, 0, 32'hFFFF_FFFF, "empty pop");
  expect_read(TS_NS, 0, 32'hFFFF_FFFF, "empty pop");
  expect_read(TS_SEC_LO, 0, 32'hFFFF_FFFF, "empty pop");
  expect_read(TS_SEC_HI, 0, 32'hFFFF_FFFF, "empty pop");

  // A burst of 20 marks on consecutive cycles into a FIFO of 16
  fw.set(TX_DELAY, 32'hFFFF_8000);
  set_time(48'd77, 30'd999_999_900);
  fw.set(TS_CTRL, 32'h0000_1001);
  tx_burst(20);
  wait_cycles(10);
  expect_read(TS_STATUS, 32'h0000_0110, 32'hFFFF_FFFF, "level 16 and overflow");
  expect_read(TS_LOST, 32'd4, 32'hFFFF_FFFF, "four transmit losses");
  expect_read(INT_STATUS, 32'h3, 32'h3, "ready and overflow interrupts");
  for (int i = 0; i < 16; i++) begin
    fw.pop(stamp, valid);
    check(valid && stamp.source == 0 && stamp.seq == 8'(i), $sformatf(
          "pop %0d: %s", i, TtsStampBoard::show(stamp)));
    if (valid) board.score(stamp);
  end
  fw.pop(stamp, valid);
  check(!valid, "a seventeenth entry");

  // Numbers go on past the dropped marks
  board.expected[0].delete();
  tx_burst(1);
  wait_cycles(10);
  fw.pop(stamp, valid);
  check(valid && stamp.seq == 8'd20, $sformatf(
        "sequence after four drops: %s", TtsStampBoard::show(stamp)));
  if (valid) board.score(stamp);

  // Clearing the flag clears every loss count
  fw.set(TS_STATUS, 32'h100);
  expect_read(TS_STATUS, 0, 32'hFFFF_FFFF, "overflow cleared");
  expect_read(TS_LOST, 0, 32'hFFFF_FFFF, "losses cleared");

  // Loss counts saturate at 255
  tx_burst(16 + 300);
  wait_cycles(10);
  expect_read(TS_LOST, 32'd255, 32'hFFFF_FFFF, "saturated loss count");
  board.expected[0].delete();
  for (int i = 0; i < 16; i++) fw.pop(stamp, valid);
  fw.set(TS_STATUS, 32'h100);

  // TS_READY is raised when a write brings the level to the threshold
  fw.set(TS_CTRL, 32'h0000_0401);
  fw.set(INT_STATUS, 32'h3FFF);
  for (int i = 1; i <= 5; i++) begin
    tx_burst(1);
    wait_cycles(10);
    fw.get(INT_STATUS, value);
    check(value[0] == (i >= 4), $sformatf("TS_READY %b at level %0d with threshold 4", value[0], i
          ));
    fw.set(INT_STATUS, 32'h1);
  end
  board.expected[0].delete();
  for (int i = 0; i < 5; i++) fw.pop(stamp, valid);

  // A pulse first seen by the edge that starts cycle c is written at the end of c + 5, as is a
  // transmit mark in cycle c + 2, which goes first. Marks one cycle earlier and later bracket it.
  fw.set(TS_CTRL, 32'h0000_0105);
  for (int lead = 1; lead <= 3; lead++) begin
    longint pulse_cycle;
    stamp_t first;
    stamp_t second;
    bit first_valid;
    bit second_valid;
    wait_cycles(rng.range(20, 40));
    pulse_cycle = cycle + 1;
    fork
      pulse_at(osc.rise_of(cycle) + osc.nominal - 1.0, 200.0);
    join_none
    wait_cycles(lead + 1);
    check(cycle == pulse_cycle + lead, $sformatf(
          "transmit mark placed in cycle %0d, not %0d", cycle, pulse_cycle + lead));
    tx_mark();
    wait_cycles(40);
    fw.pop(first, first_valid);
    fw.pop(second, second_valid);
    if (first_valid) board.score(first);
    if (second_valid) board.score(second);
    check(
        first_valid && second_valid && first.source == (lead <= 2 ? 2'd0 : 2'd2) &&
              second.source == (lead <= 2 ? 2'd2 : 2'd0),
        $sformatf(
        "transmit mark %0d cycles after the pulse's first sample: popped source %0d then %0d",
        lead,
        first.source,
        second.source
        ));
  end
  fw.set(TS_CTRL, 32'h0000_0100);
  fw.pop_on_ready = 1;
endtask

// Hold i_tx_mark high for a number of consecutive cycles
task tx_burst(int count);
  @(negedge vif.clk);
  vif.tx_mark = 1;
  repeat (count) @(negedge vif.clk);
  vif.tx_mark = 0;
endtask

// Every interrupt source, the pending view, the line and the clear
task test_interrupts();
  bit [31:0] value;
  bit [13:0] seen;
  bit reached;
  real elapsed;
  needs_probe = 1;
  bring_up();
  fw.set(INT_ENABLE, 32'h3FFF);
  seen = 0;

  // Transmit stamp, then overflow
  fw.set(TS_CTRL, 32'h0000_0101);
  tx_burst(1);
  wait_cycles(10);
  take_irq(IRQ_TS_READY, seen);
  tx_burst(17);
  wait_cycles(10);
  take_irq(IRQ_TS_OVERFLOW, seen);
  fw.drain();
  board.expected[0].delete();
  fw.set(TS_STATUS, 32'h100);
  fw.set(TS_CTRL, 32'h0000_0100);

  // Servo state, lock gained and lost, hold entered and left, step
  configure_servo(2, 0, 1, 0, 0, 0, 100, 1000, 2, 1, 0);
  fw.set(SERVO_FW_TIMEOUT, 32'd1_000_000);
  fw.set(SERVO_STEP_THRESHOLD, 32'd65536);
  servo_control(1, 0, 1);
  wait_cycles(10);
  take_irq(IRQ_SERVO_STATE, seen);
  firmware_update(10);
  firmware_update(-10);
  wait_state(4'b0100, 20000.0, reached, elapsed);
  take_irq(IRQ_LOCK_GAINED, seen);
  firmware_update(5000);
  take_irq(IRQ_LOCK_LOST, seen);
  servo_control(1, 1, 1);
  wait_cycles(20);
  take_irq(IRQ_HOLD_ENTERED, seen);
  servo_control(1, 0, 1);
  firmware_update(10);
  firmware_update(10);
  take_irq(IRQ_HOLD_LEFT, seen);
  firmware_update(200000);
  take_irq(IRQ_SERVO_STEP, seen);
  servo_control(0);

  // Slew done
  begin
    bit error;
    fw.start_slew(48'sd65536, 32'h0100_0000, error);
    wait_cycles(300);
    take_irq(IRQ_SLEW_DONE, seen);
  end

  // PPS edge, with a clear in the same cycle as the set
  fw.set(TOD_SECOND, 32'd2000);
  fw.set(PPS_WIDTH, 32'd10);
  fw.set(PPS_CTRL, 32'h1);
  wait_cycles(300);
  take_irq(IRQ_PPS_OUT, seen);
  clear_with_pps_edge();

  // Pulse in and pulse missing
  fw.set(TS_CTRL, 32'h0000_0104);
  pulse_at($realtime + 100.0, 50.0);
  wait_cycles(40);
  take_irq(IRQ_PULSE_IN, seen);
  fw.drain();
  fw.set(SERVO_CTRL, 32'h1);
  fw.set(SERVO_PULSE_TIMEOUT, 32'd500);
  servo_control(1);
  wait_cycles(700);
  take_irq(IRQ_PULSE_MISSING, seen);
  servo_control(0);
  fw.set(TS_CTRL, 32'h0000_0100);

  // Reference lost and helper mismatch from the DDMTD
  enable_dmtd(DEFAULT_K, 0, DEFAULT_GLITCH);
  wait_cycles(5000);
  fw.set(INT_STATUS, 32'h3FFF);
  ref_clock.stop();
  wait_cycles(4000);
  take_irq(IRQ_REF_LOST, seen);
  ref_clock.start();
  wait_cycles(5000);
  set_helper_ratio(DEFAULT_K - 1);
  wait_cycles(6000);
  take_irq(IRQ_HELPER_MISMATCH, seen);
  set_helper_ratio(DEFAULT_K);

  // Enable masks the line but not the status
  fw.set(INT_STATUS, 32'h3FFF);
  fw.set(INT_ENABLE, 32'h0);
  fw.set(PPS_CTRL, 32'h1);
  wait_cycles(300);
  fw.get(INT_STATUS, value);
  check(value[IRQ_PPS_OUT] && vif.irq === 1'b0, $sformatf(
        "PPS_OUT with the enable clear: status 0x%04h, o_irq %b", value, vif.irq));
  expect_read(INT_PENDING, 0, 32'hFFFF_FFFF, "pending with every enable clear");
  figure($sformatf("interrupt sources seen 0x%04h", seen));
endtask

// Check one interrupt source: status bit, pending view, line, and the clear
task take_irq(int source, ref bit [13:0] seen);
  bit [31:0] status;
  bit [31:0] pending;
  bit [31:0] enable;
  fw.get(INT_STATUS, status);
  fw.get(INT_PENDING, pending);
  fw.get(INT_ENABLE, enable);
  check(status[source], $sformatf("%s not raised (INT_STATUS 0x%04h)", IRQ_NAMES[source], status));
  check((pending & status & enable) == (status & enable) && (pending & ~enable) == 0, $sformatf(
        "INT_PENDING 0x%04h with status 0x%04h and enable 0x%04h", pending, status, enable));
  check((status & enable) == 0 || vif.irq === 1'b1, $sformatf(
        "o_irq %b with status 0x%04h and enable 0x%04h", vif.irq, status, enable));
  if (status[source]) seen[source] = 1;
  fw.set(INT_STATUS, status);
  fw.get(INT_STATUS, status);
  check(!status[source] || source == IRQ_PPS_OUT, $sformatf(
        "%s still set after the clear", IRQ_NAMES[source]));
endtask

// A clear of PPS_OUT in the cycle of its set leaves it set
task clear_with_pps_edge();
  longint edge_cycle;
  bit [31:0] status;
  bit error;
  fw.set(INT_STATUS, 32'h3FFF);
  wait_cycles(2);
  while (cycles_to_carry() < 8) wait_cycles(4);
  edge_cycle = cycle + cycles_to_carry();
  write_at(edge_cycle, INT_STATUS, 32'(1 << IRQ_PPS_OUT), error);
  wait_cycles(3);
  fw.get(INT_STATUS, status);
  check(model.pps_rise_cycles.size() > 0 && model.pps_rise_cycles[$] == edge_cycle, $sformatf(
        "PPS edge expected in cycle %0d", edge_cycle));
  check(status[IRQ_PPS_OUT], "PPS_OUT cleared by a write in the cycle of its edge");
endtask

// Write one firmware error and run the servo model on it
task firmware_update(longint error_value);
  bit error;
  fw.firmware_error(error_value, error);
  if (error) fail("firmware error refused");
  void'(servo.update(error_value, 1));
  wait_cycles(100);
endtask

// One write for the reset_held_write test, with the answer the specification gives
typedef struct {
  bit [11:0] address;
  bit [31:0] data;
  bit [3:0] strobe;
  bit refused;
  string why;
} held_write_t;

function void add_held(ref held_write_t list[$], input bit [11:0] address, input bit [31:0] data,
                       input bit refused, input string why, input bit [3:0] strobe = 4'hF);
  list.push_back('{address, data, strobe, refused, why});
endfunction

// Value a register reads just after a reset and one held write, and whether the test can tell
function bit held_read_value(held_write_t item, output bit [31:0] value);
  int index;
  index = -1;
  foreach (REG_TABLE[i]) if (REG_TABLE[i].address == item.address) index = i;
  if (index < 0) return 0;
  case (REG_TABLE[index].access)
    ACCESS_RW: value = item.refused ? REG_TABLE[index].reset : item.data & REG_TABLE[index].mask;
    ACCESS_W: value = 0;
    // Nothing sets a status bit in the few cycles after the reset, so a clear leaves 0
    ACCESS_W1C: value = 0;
    default: value = REG_TABLE[index].reset;
  endcase
  return 1;
endfunction

// Run one write whose setup phase is in cycle r0 - lead, across a core reset of length cycles
// that ends in r0, and read the register back
task held_write(held_write_t item, int length, int lead);
  apb_transfer_t transfer;
  longint first_reset;
  longint r0;
  longint setup;
  bit [31:0] value;
  bit [31:0] expected;
  bit error;
  string what;
  what = $sformatf(
      "%s 0x%08h strobes %b (%s), reset of %0d, setup in r0-%0d",
      reg_name(item.address),
      item.data,
      item.strobe,
      item.why,
      length,
      lead
  );

  // Place the reset and the setup phase from the next rising edge
  fw.bus.get(1);
  wait_cycles(1);
  first_reset = cycle + rng.range(2, 5);
  r0 = first_reset + length;
  setup = r0 - lead;
  watched.delete();
  watching = 1;
  transfer = '{write: 1, address: item.address, data: item.data, strobe: item.strobe, default: 0};
  fork
    begin
      wait_cycles(first_reset - cycle);
      vif.rst_n = 0;
      wait_cycles(length);
      vif.rst_n = 1;
    end
    begin
      wait_cycles(setup - cycle);
      fw.apb.transfer(transfer);
    end
  join
  wait_cycles(1);
  watching = 0;

  // Check the stimulus as the pins saw it
  for (longint c = setup; c <= r0; c++) begin
    core_sample_t s;
    if (!watched.exists(c)) begin
      fail($sformatf("%s: no sample of cycle r0%0d", what, c - r0));
      continue;
    end
    s = watched[c].pins;
    check(s.psel && s.penable == (c > setup) && s.pwrite && s.paddr == item.address &&
              s.pwdata == item.data && s.pstrb == item.strobe,
          $sformatf("%s: bench drove the wrong transfer in r0%0d", what, c - r0));
    check(s.rst_n == (c >= r0 || c < first_reset), $sformatf(
          "%s: bench drove i_rst_n %b in r0%0d", what, s.rst_n, c - r0));
  end

  // Ready only in r0, and the error with it when the write is refused
  for (longint c = setup; c < r0; c++)
  if (watched.exists(c))
    check(watched[c].pins.pready === 1'b0, $sformatf(
          "%s: o_pready %b in r0-%0d", what, watched[c].pins.pready, r0 - c));
  if (watched.exists(r0)) begin
    check(watched[r0].pins.pready === 1'b1, $sformatf(
          "%s: o_pready %b in r0", what, watched[r0].pins.pready));
    check(watched[r0].pins.pslverr === item.refused, $sformatf(
          "%s: o_pslverr %b in r0, expected %b", what, watched[r0].pins.pslverr, item.refused));
  end
  check(transfer.error == item.refused && transfer.wait_states == lead - 1, $sformatf(
        "%s: driver saw error %b after %0d wait states", what, transfer.error, transfer.wait_states));

  // A refused write leaves the reset value, an accepted one its value
  fw.apb.read(item.address, value, error);
  fw.bus.put(1);
  check(!error, $sformatf("%s: read back refused", what));
  if (held_read_value(item, expected))
    check(value == expected, $sformatf(
          "%s: %s reads 0x%08h, expected 0x%08h", what, reg_name(item.address), value, expected));
endtask

// Refused and accepted writes of every region, each held across core resets of 1 to 6 cycles
task test_reset_held_write();
  held_write_t regions[5][$];
  string names[5];
  int errors_before;
  int refused;
  bring_up();

  // Global registers
  names[0] = "global";
  add_held(regions[0], SCRATCH, 32'h5A5A_C3C3, 0, "any value");
  add_held(regions[0], SCRATCH, 32'h1234_5678, 1, "partial strobes", 4'b0111);
  add_held(regions[0], INT_ENABLE, 32'h0000_2401, 0, "three sources");
  add_held(regions[0], INT_STATUS, 32'hFFFF_FFFF, 0, "clear all");
  add_held(regions[0], ID, 32'h0000_0000, 1, "read only");

  // Time of day and PPS
  names[1] = "time of day";
  add_held(regions[1], TOD_SECOND, 32'd465, 1, "second of 465");
  add_held(regions[1], TOD_SECOND, 32'd1_000_000_001, 1, "second above 10^9");
  add_held(regions[1], TOD_SECOND, 32'd999, 1, "second of 999");
  add_held(regions[1], TOD_SECOND, 32'd1000, 0, "second of 1000");
  add_held(regions[1], TOD_SECOND, 32'd999_999_999, 0, "second below 10^9");
  add_held(regions[1], TOD_INCR_NS, 32'h0, 1, "increment of 0 ns");
  add_held(regions[1], TOD_INCR_NS, 32'h10, 1, "increment of 0 ns in bits 3:0");
  add_held(regions[1], TOD_INCR_NS, 32'h15, 0, "increment of 5 ns");
  add_held(regions[1], PPS_WIDTH, 32'h0, 1, "PPS width of 0");
  add_held(regions[1], PPS_WIDTH, 32'd25, 0, "PPS width of 25");
  add_held(regions[1], TOD_COMMIT, 32'h0, 1, "commit with no command");
  add_held(regions[1], TOD_COMMIT, 32'h3, 1, "commit with both commands");
  add_held(regions[1], TOD_COMMIT, 32'h1, 0, "set from the reset shadow");
  add_held(regions[1], TOD_SLEW_COMMIT, 32'h1, 1, "slew at the reset rate of 0");
  add_held(regions[1], TOD_SLEW_COMMIT, 32'h3, 1, "slew start and cancel");
  add_held(regions[1], TOD_SLEW_COMMIT, 32'h2, 0, "slew cancel");
  add_held(regions[1], TOD_STATUS, 32'h1, 1, "read only");

  // Timestamps
  names[2] = "timestamp";
  add_held(regions[2], TS_CTRL, 32'h0000_0007, 1, "threshold 0");
  add_held(regions[2], TS_CTRL, 32'h0000_1100, 1, "threshold 17");
  add_held(regions[2], TS_CTRL, 32'h0000_1000, 0, "threshold 16");
  add_held(regions[2], TS_CTRL, 32'h0000_0500, 0, "threshold 5");
  add_held(regions[2], TX_DELAY, 32'hFFFF_FF00, 0, "negative delay");
  add_held(regions[2], TX_DELAY, 32'h0000_0100, 1, "partial strobes", 4'b0011);
  add_held(regions[2], TS_STATUS, 32'h0000_0100, 0, "overflow clear");
  add_held(regions[2], TS_LOST, 32'h1, 1, "read only");

  // Servo
  names[3] = "servo";
  add_held(regions[3], SERVO_COUNTS, 32'h000E_4F00, 1, "lock count 0");
  add_held(regions[3], SERVO_COUNTS, 32'h000E_0012, 1, "resume count 0");
  add_held(regions[3], SERVO_COUNTS, 32'h000E_4F12, 0, "counts 18 and 79");
  add_held(regions[3], SERVO_CTRL, 32'h0000_0007, 1, "source 3");
  add_held(regions[3], SERVO_CTRL, 32'h0000_0003, 1, "source 3 with the DCO");
  add_held(regions[3], SERVO_CTRL, 32'h0000_0006, 0, "firmware source and rate in IDLE");
  add_held(regions[3], SERVO_CTRL, 32'h0000_0041, 0, "pulse source with step in IDLE");
  add_held(regions[3], SERVO_FW_ERROR_HI, 32'h0000_1234, 1, "firmware error with the reset source");
  add_held(regions[3], SERVO_KP, 32'h0012_3456, 0, "gain");
  add_held(regions[3], SERVO_OUT, 32'h1, 1, "read only");

  // DDMTD
  names[4] = "DDMTD";
  add_held(regions[4], DMTD_CTRL, 32'h0004_0090, 1, "K of 9");
  add_held(regions[4], DMTD_CTRL, 32'h0004_0110, 1, "K of 17");
  add_held(regions[4], DMTD_CTRL, 32'h0004_90A0, 1, "M of 9");
  add_held(regions[4], DMTD_CTRL, 32'h0000_00A0, 1, "glitch of 0");
  add_held(regions[4], DMTD_CTRL, 32'h0008_80B1, 1, "K, M and glitch change in the enabling write");
  add_held(regions[4], DMTD_CTRL, 32'h0008_80B0, 0, "K 11, M 8, glitch 8");
  add_held(regions[4], DMTD_CTRL, 32'h0001_8100, 0, "K 16, M 8, glitch 1");
  add_held(regions[4], DMTD_CTRL, 32'h0004_00A1, 0, "enable with the reset fields");
  add_held(regions[4], DMTD_LOST_COUNT, 32'h1, 1, "read only");

  // Every write at every setup cycle from the one before the reset to the last reset cycle
  foreach (regions[region]) begin
    errors_before = errors;
    refused = 0;
    foreach (regions[region][i]) begin
      int failed;
      failed = 0;
      if (regions[region][i].refused) refused++;
      for (int length = 1; length <= 6; length++)
        for (int lead = length + 1; lead >= 1; lead--) begin
          int errors_placed;
          errors_placed = errors;
          held_write(regions[region][i], length, lead);
          if (errors != errors_placed) failed++;
        end
      if (failed > 0)
        note($sformatf(
             "%s 0x%08h (%s) failed at %0d of 27 placements",
             reg_name(regions[region][i].address),
             regions[region][i].data,
             regions[region][i].why,
             failed
             ));
    end
    note($sformatf(
         "%s region: %0d writes (%0d refused) at 27 placements each, %0d errors",
         names[region],
         regions[region].size(),
         refused,
         errors - errors_before
         ));
  end
  figure($sformatf("%0d writes held across a core reset", model.write_count));
endtask
