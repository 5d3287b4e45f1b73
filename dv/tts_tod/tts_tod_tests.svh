// Directed tests of the time of day unit and the APB slave

int failures;
int first_cycle;

task automatic begin_test(string name);
  test_name = name;
  mismatches = 0;
  failures = 0;
  first_cycle = checked_cycles;
  $display("- %s: start", name);
  reset_core(3);
  idle(2);
endtask

task automatic fail(string reason);
  failures++;
  if (failures <= MISMATCH_SHOWN) $display("- %s: %s", test_name, reason);
endtask

task automatic end_test();
  idle(4);
  $display("- %s: %0d cycles compared with the model", test_name, checked_cycles - first_cycle);
  if (mismatches == 0 && failures == 0) begin
    $display("PASS tts_tod.%s", test_name);
  end else begin
    $display("FAIL tts_tod.%s: %0d mismatches against the model, %0d failed checks", test_name,
             mismatches, failures);
  end
endtask

task automatic expect_refused(input bit write_access, input logic [11:0] addr,
                              input logic [31:0] data, input logic [3:0] strobe);
  logic [31:0] rdata;
  bit error;
  apb(write_access, addr, data, strobe, rdata, error);
  if (!error) fail($sformatf("access to %03h with %08h was not refused", addr, data));
  if (rdata != '0) fail($sformatf("refused read of %03h returned %08h", addr, rdata));
endtask

task automatic set_time(input longint unsigned sec, input longint unsigned ns,
                        input longint unsigned frac);
  write_ok(TOD_SHADOW_SEC_LO, sec[31:0]);
  write_ok(TOD_SHADOW_SEC_HI, 32'(sec[47:32]));
  write_ok(TOD_SHADOW_NS, ns[31:0]);
  write_ok(TOD_SHADOW_FRAC, 32'(frac[15:0]));
  write_ok(TOD_COMMIT, 32'h1);
endtask

task automatic load_shadow(input longint unsigned sec, input longint unsigned ns,
                           input longint unsigned frac);
  write_ok(TOD_SHADOW_SEC_LO, sec[31:0]);
  write_ok(TOD_SHADOW_SEC_HI, 32'(sec[47:32]));
  write_ok(TOD_SHADOW_NS, ns[31:0]);
  write_ok(TOD_SHADOW_FRAC, 32'(frac[15:0]));
endtask

// APB timing, refusals and region forwarding
task automatic test_apb();
  logic [31:0] data;
  bit error;
  int unsigned strobes_before;
  begin_test("apb");

  read(12'h000, data);
  if (data != 32'h4D54_5453) fail($sformatf("ID reads %08h", data));
  if (last_waits != 1) fail($sformatf("read took %0d wait states", last_waits));
  read(12'h004, data);
  if (data != 32'h0001_0000) fail($sformatf("VERSION reads %08h", data));

  write(SCRATCH, 32'hA5A5_5A5A, error);
  if (error || last_waits != 0) fail("SCRATCH write refused or waited");
  read(SCRATCH, data);
  if (data != 32'hA5A5_5A5A) fail("SCRATCH read back");

  // Refused accesses change nothing
  expect_refused(1, SCRATCH, 32'h1234_5678, 4'h3);
  expect_refused(1, SCRATCH, 32'h1234_5678, 4'h0);
  read(SCRATCH, data);
  if (data != 32'hA5A5_5A5A) fail("a partial write changed SCRATCH");
  expect_refused(1, 12'h000, 32'h0, 4'hF);
  expect_refused(1, INT_PENDING, 32'hFFFF, 4'hF);
  expect_refused(0, 12'h00C, 32'h0, 4'h0);
  expect_refused(1, 12'h00C, 32'h0, 4'hF);
  expect_refused(0, 12'h01C, 32'h0, 4'h0);
  expect_refused(0, 12'h0FC, 32'h0, 4'h0);
  expect_refused(0, 12'h500, 32'h0, 4'h0);
  expect_refused(1, 12'h800, 32'h0, 4'hF);
  expect_refused(0, 12'hFFC, 32'h0, 4'h0);
  expect_refused(0, 12'h14C, 32'h0, 4'h0);
  expect_refused(0, 12'h16C, 32'h0, 4'h0);
  expect_refused(1, TOD_NS, 32'h0, 4'hF);
  expect_refused(1, TOD_STATUS, 32'h0, 4'hF);
  expect_refused(1, PPS_COUNT, 32'h0, 4'hF);
  expect_refused(1, TOD_INCR_NS, 32'h0000_0010, 4'hF);
  expect_refused(1, TOD_SECOND, 32'd999, 4'hF);
  expect_refused(1, TOD_SECOND, 32'd1_000_000_001, 4'hF);
  expect_refused(1, PPS_WIDTH, 32'd0, 4'hF);
  expect_refused(1, TOD_INCR_FRAC, 32'h1, 4'h7);

  // A write-only register reads zero without an error
  apb(0, TOD_COMMIT, 0, 4'h0, data, error);
  if (error || data != 0) fail("TOD_COMMIT read");
  apb(0, TOD_SLEW_COMMIT, 0, 4'h0, data, error);
  if (error || data != 0) fail("TOD_SLEW_COMMIT read");

  // Unused bits read zero
  write_ok(TOD_SHADOW_SEC_HI, 32'hFFFF_FFFF);
  read(TOD_SHADOW_SEC_HI, data);
  if (data != 32'h0000_FFFF) fail("TOD_SHADOW_SEC_HI keeps unused bits");
  write_ok(TOD_INCR_NS, 32'hFFFF_FFF3);
  read(TOD_INCR_NS, data);
  if (data != 32'h3) fail("TOD_INCR_NS keeps unused bits");

  // Forward to the other regions, one strobe per access
  for (int region = 0; region < 3; region++) begin
    logic [11:0] base = 12'h200 + 12'(region) * 12'h100;
    strobes_before = stub_strobes[region];
    write_ok(base + 12'h014, 32'hC0DE_0000 + region);
    read(base + 12'h014, data);
    if (data != 32'hC0DE_0000 + region) fail($sformatf("region %0d read back %08h", region, data));
    expect_refused(1, base + 12'h07C, 32'h1, 4'hF);
    expect_refused(0, base + 12'h094, 32'h0, 4'h0);
    if (stub_strobes[region] != strobes_before + 4) begin
      fail($sformatf("region %0d saw %0d strobes for 4 accesses", region,
                     stub_strobes[region] - strobes_before));
    end
    strobes_before = stub_strobes[region];
    expect_refused(1, base + 12'h014, 32'h1, 4'hE);
    if (stub_strobes[region] != strobes_before) fail("a partial write reached a region");
    read(base + 12'h014, data);
    if (data != 32'hC0DE_0000 + region) fail("a partial write changed a region");
  end
  end_test();
endtask

// Interrupt status, enable, pending and the output
task automatic test_irq();
  logic [31:0] data;
  bit error;
  begin_test("irq");
  write_ok(INT_ENABLE, 32'hFFFF_FFFF);
  read(INT_ENABLE, data);
  if (data != 32'h3FFF) fail($sformatf("INT_ENABLE reads %08h", data));

  @(negedge clk);
  bench_events = 14'h0009;
  @(negedge clk);
  bench_events = '0;
  if (u_csr.int_status_r != 14'h0009) fail("INT_STATUS was not set in the cycle after the event");
  if (!irq) fail("o_irq low with a pending interrupt");
  read(INT_PENDING, data);
  if (data != 32'h9) fail($sformatf("INT_PENDING reads %08h", data));

  // Clear one bit
  write_ok(INT_STATUS, 32'h1);
  read(INT_STATUS, data);
  if (data != 32'h8) fail($sformatf("INT_STATUS reads %08h after a clear", data));

  // A set and a clear in one cycle leave the bit set
  fork
    write_ok(INT_STATUS, 32'h20);
    begin
      @(negedge clk);
      @(negedge clk);
      bench_events = 14'h0020;
      @(negedge clk);
      bench_events = '0;
    end
  join
  read(INT_STATUS, data);
  if (data != 32'h28) fail($sformatf("INT_STATUS reads %08h after a set with a clear", data));

  // Masked sources stay in the status only
  write_ok(INT_ENABLE, 32'h0);
  if (irq) fail("o_irq high with nothing enabled");
  read(INT_PENDING, data);
  if (data != 0) fail("INT_PENDING with nothing enabled");
  for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
    if (bit_index == IRQ_PPS_OUT || bit_index == IRQ_SLEW_DONE) continue;
    @(negedge clk);
    bench_events = 14'(1) << bit_index;
    @(negedge clk);
    bench_events = '0;
  end
  write_ok(INT_ENABLE, 32'(1) << IRQ_LOCK_LOST);
  if (!irq) fail("o_irq low with LOCK_LOST enabled and set");
  write_ok(INT_STATUS, 32'hFFFF_FFFF);
  if (irq) fail("o_irq high after clearing every bit");
  end_test();
endtask

// Resets in the middle of traffic and an access right after
task automatic test_reset();
  logic [31:0] data;
  bit error;
  begin_test("reset");
  write_ok(TOD_SECOND, 32'd1000);
  write_ok(PPS_WIDTH, 32'd40);
  write_ok(PPS_CTRL, 32'h1);
  write_ok(INT_ENABLE, 32'h3FFF);
  set_time(48'd5, 64'd900, 64'd0);
  idle(30);

  // Reset in the wait state of a read
  fork
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = TOD_NS;
      @(negedge clk);
      penable = 1'b1;
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      rst_n = 1'b1;
    end
  join

  // Setup phase in reset, access after it
  @(negedge clk);
  rst_n = 1'b0;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = 12'h004;
  @(negedge clk);
  rst_n = 1'b1;
  penable = 1'b1;
  @(negedge clk);
  #2;
  if (!pready || prdata != 32'h0001_0000) fail("read across the end of reset");
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;

  // Access right after reset
  reset_core(5);
  write(SCRATCH, 32'h55, error);
  read(SCRATCH, data);
  if (error || data != 32'h55) fail("write in the first cycle after reset");
  read(TOD_SECOND, data);
  if (data != 32'd1_000_000_000) fail("TOD_SECOND was not reset");
  read(PPS_WIDTH, data);
  if (data != 32'd12_500_000) fail("PPS_WIDTH was not reset");
  read(TOD_INCR_NS, data);
  if (data != 32'd8) fail("TOD_INCR_NS was not reset");
  end_test();
endtask

// Addend and carry over random settings
task automatic test_advance();
  begin_test("advance");
  write_ok(TOD_SECOND, 32'd1000);
  for (int round = 0; round < 40; round++) begin
    write_ok(TOD_INCR_NS, 32'(1 + draw_below(15)));
    write_ok(TOD_INCR_FRAC, draw());
    write_ok(TOD_RATE, draw());
    @(negedge clk);
    servo_rate = draw();
    servo_rate_enable = draw_below(2) == 1;
    if (round % 8 == 3) write_ok(TOD_SECOND, 32'(1000 + draw_below(2000)));
    idle(20 + int'(draw_below(60)));
  end

  // The smallest addend clamps at zero
  write_ok(TOD_INCR_NS, 32'h1);
  write_ok(TOD_INCR_FRAC, 32'h0);
  write_ok(TOD_RATE, 32'h8000_0000);
  @(negedge clk);
  servo_rate = 32'sh8000_0000;
  servo_rate_enable = 1'b1;
  write_ok(TOD_SLEW_RATE, 32'h8000_0000);
  write_ok(TOD_SLEW_LO, 32'hFC18_0000);
  write_ok(TOD_SLEW_HI, 32'hFFFF);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  idle(20);
  if (tod_addend != 0) fail("the negative addend sum was not clamped at zero");
  write_ok(TOD_SLEW_COMMIT, 32'h2);
  @(negedge clk);
  servo_rate_enable = 1'b0;

  // A second length lowered below the nanoseconds carries every cycle until they are below it
  write_ok(TOD_INCR_NS, 32'h8);
  write_ok(TOD_RATE, 32'h0);
  write_ok(TOD_SECOND, 32'd1_000_000);
  set_time(48'd7, 64'd60_000, 64'd0);
  idle(4);
  write_ok(TOD_SECOND, 32'd1000);
  idle(80);
  if (tod_ns >= 1000) fail("nanoseconds stayed above a lowered second length");
  end_test();
endtask

// Sets, commit steps and servo steps
task automatic test_set_step();
  longint unsigned second;
  longint unsigned sec;
  longint unsigned ns;
  longint offset;
  logic [31:0] data;
  bit error;
  begin_test("set_step");
  for (int round = 0; round < 60; round++) begin
    if (round % 20 == 0) begin
      second = round == 0 ? 1_000_000_000 : 1000 + draw_below(100_000);
      write_ok(TOD_SECOND, 32'(second));
    end
    write_ok(TOD_INCR_NS, 32'(1 + draw_below(15)));
    write_ok(TOD_INCR_FRAC, draw());

    // Offsets at the edges of the range as often as inside it
    case (draw_below(4))
      0: ns = second - 1 - draw_below(4);
      1: ns = draw_below(4);
      default: ns = draw_below(second);
    endcase
    sec = draw_below(3) == 0 ? 48'hFFFF_FFFF_FFFF - draw_below(3) : draw() & 48'hFFFF_FFFF_FFFF;
    load_shadow(sec, ns, draw());
    case (draw_below(5))
      0: write_ok(TOD_COMMIT, 32'h1);
      1: write_ok(TOD_COMMIT, 32'h2);
      2: begin
        offset = longint'(draw_below(2 * second * 65536 - 1)) - longint'(second * 65536 - 1);
        apb(1, TOD_COMMIT, 32'h2, 4'hF, data, error, 1, offset);
        if (error) fail("step with a servo step refused");
      end
      3: begin
        offset = longint'(draw_below(2 * second * 65536 - 1)) - longint'(second * 65536 - 1);
        apb(1, TOD_COMMIT, 32'h1, 4'hF, data, error, 1, offset);
        if (error) fail("set with a servo step refused");
      end
      default: begin
        offset = draw_below(2) == 0 ? longint'(second * 65536 - 1) : -longint'(second * 65536 - 1);
        servo_step(offset);
      end
    endcase
    idle(int'(draw_below(8)));

    // Read the whole time through the holding registers
    read(TOD_NS, data);
    read(TOD_SEC_LO, data);
    read(TOD_SEC_HI, data);
    read(TOD_FRAC, data);
  end

  // Steps that land just before, on and after the second carry, with and without a servo step
  write_ok(TOD_SECOND, 32'd1000);
  write_ok(TOD_INCR_NS, 32'h8);
  write_ok(TOD_INCR_FRAC, 32'h0);
  second = 1000;
  for (int phase = 960; phase < 1000; phase++) begin
    load_shadow(48'd1, phase % 2 == 0 ? 64'd999 : 64'd990, 64'hFFFF);
    while ((model.ns() + second - phase) % second >= 8) @(negedge clk);
    #1;
    if (phase % 3 == 0) begin
      apb(1, TOD_COMMIT, 32'h2, 4'hF, data, error, 1, 990 * 65536);
    end else begin
      apb(1, TOD_COMMIT, 32'h2, 4'hF, data, error);
    end
    if (error) fail("step near the second carry refused");
  end
  for (int phase = 0; phase < 16; phase++) begin
    while ((model.ns() + second - phase) % second >= 8) @(negedge clk);
    servo_step(-longint'(second * 65536 - 1) + longint'(draw_below(20 * 65536)));
  end

  // A second length written in the cycle of a servo step is refused
  for (int round = 0; round < 8; round++) begin
    longint unsigned next_second = round % 2 == 0 ? 1000 : 3000;
    offset = longint'(draw_below(2 * second * 65536 - 1)) - longint'(second * 65536 - 1);
    apb(1, TOD_SECOND, 32'(next_second), 4'hF, data, error, 1, offset);
    if (!error) fail("TOD_SECOND write with a servo step accepted");
    write_ok(TOD_SECOND, 32'(next_second));
    second = next_second;
    idle(int'(draw_below(400)));
  end

  // Commits the specification refuses
  load_shadow(48'd1, second, 0);
  expect_refused(1, TOD_COMMIT, 32'h1, 4'hF);
  load_shadow(48'd1, 5, 0);
  expect_refused(1, TOD_COMMIT, 32'h0, 4'hF);
  expect_refused(1, TOD_COMMIT, 32'h3, 4'hF);
  write_ok(TOD_SLEW_RATE, 32'h1000);
  write_ok(TOD_SLEW_LO, 32'h10_0000);
  write_ok(TOD_SLEW_HI, 32'h0);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  expect_refused(1, TOD_COMMIT, 32'h2, 4'hF);
  write_ok(TOD_SLEW_COMMIT, 32'h2);
  write_ok(TOD_COMMIT, 32'h2);
  read(TOD_STATUS, data);
  if (data[0] != 1'b1) fail("TOD_STATUS.VALID low after sets");
  end_test();
endtask

// Slew amounts, completion and refusals
task automatic test_slew();
  logic [31:0] data;
  longint offset;
  begin_test("slew");
  write_ok(INT_ENABLE, 32'(1) << IRQ_SLEW_DONE);
  write_ok(TOD_INCR_NS, 32'h8);
  write_ok(TOD_INCR_FRAC, 32'h0);

  // Refusals, with a rate above half of a 1 ns increment
  expect_refused(1, TOD_SLEW_COMMIT, 32'h1, 4'hF);
  write_ok(TOD_INCR_NS, 32'h1);
  write_ok(TOD_SLEW_RATE, 32'h8000_0001);
  expect_refused(1, TOD_SLEW_COMMIT, 32'h1, 4'hF);
  write_ok(TOD_INCR_FRAC, 32'h2);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  write_ok(TOD_SLEW_COMMIT, 32'h2);
  write_ok(TOD_INCR_NS, 32'h8);
  write_ok(TOD_INCR_FRAC, 32'h0);
  expect_refused(1, TOD_SLEW_COMMIT, 32'h3, 4'hF);
  write_ok(TOD_SLEW_COMMIT, 32'h0);
  write_ok(TOD_SLEW_COMMIT, 32'h2);

  for (int round = 0; round < 24; round++) begin
    offset = longint'(draw_below(2_000_000)) - 1_000_000;
    if (round == 5) offset = 0;
    write_ok(TOD_SLEW_LO, offset[31:0]);
    write_ok(TOD_SLEW_HI, 32'(offset[47:32]));
    write_ok(TOD_SLEW_RATE, draw_below(4) == 0 ? 32'(1 + draw_below(64'hFFFF_FFFF)) :
                                                 32'(64'h8000_0000 + draw_below(64'h7FFF_FFFF)));
    write_ok(TOD_SLEW_COMMIT, 32'h1);
    if (offset != 0) expect_refused(1, TOD_SLEW_COMMIT, 32'h1, 4'hF);
    read(TOD_SLEW_REMAIN, data);
    if (round % 6 == 2) write_ok(TOD_SLEW_RATE, 32'(1 + draw_below(64'hFFFF_FFFF)));
    if (round % 6 == 4) write_ok(TOD_SLEW_COMMIT, 32'h2);
    for (int wait_cycles = 0; wait_cycles < 400 && u_tod.slew_busy; wait_cycles++) idle(1);
    if (u_tod.slew_busy) write_ok(TOD_SLEW_COMMIT, 32'h2);
    read(INT_STATUS, data);
    write_ok(INT_STATUS, 32'hFFFF_FFFF);
  end

  // An amount exactly equal to the rate ends the slew
  write_ok(TOD_SLEW_RATE, 32'h8000_0000);
  write_ok(TOD_SLEW_LO, 32'h0001_0000);
  write_ok(TOD_SLEW_HI, 32'h0);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  idle(4);
  if (!u_csr.int_status_r[IRQ_SLEW_DONE]) fail("SLEW_DONE missing after amounts equal to the rate");
  write_ok(INT_STATUS, 32'hFFFF_FFFF);
  write_ok(TOD_SLEW_LO, 32'hFFFF_0000);
  write_ok(TOD_SLEW_HI, 32'hFFFF);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  idle(4);
  if (!u_csr.int_status_r[IRQ_SLEW_DONE]) fail("SLEW_DONE missing after a negative slew");

  // The remaining offset saturates to a signed word
  write_ok(TOD_SLEW_RATE, 32'h1);
  write_ok(TOD_SLEW_LO, 32'hFFFF_FFFF);
  write_ok(TOD_SLEW_HI, 32'h7FFF);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  read(TOD_SLEW_REMAIN, data);
  if (data != 32'h7FFF_FFFF) fail($sformatf("TOD_SLEW_REMAIN reads %08h, not saturated", data));
  write_ok(TOD_SLEW_COMMIT, 32'h2);
  write_ok(TOD_SLEW_LO, 32'h0);
  write_ok(TOD_SLEW_HI, 32'h8000);
  write_ok(TOD_SLEW_COMMIT, 32'h1);
  read(TOD_SLEW_REMAIN, data);
  if (data != 32'h8000_0000) fail($sformatf("TOD_SLEW_REMAIN reads %08h, not saturated", data));
  write_ok(TOD_SLEW_COMMIT, 32'h2);
  end_test();
endtask

// PPS edges, widths, skips and the special cases
task automatic test_pps();
  logic [31:0] data;
  bit error;
  longint offset;
  longint unsigned increment_ns;
  int edges_before;
  begin_test("pps");
  write_ok(INT_ENABLE, 32'(1) << IRQ_PPS_OUT);
  write_ok(TOD_SECOND, 32'd1000);
  write_ok(PPS_WIDTH, 32'd20);
  write_ok(PPS_CTRL, 32'h1);
  idle(400);
  read(PPS_COUNT, data);
  if (data < 2) fail($sformatf("only %0d edges in 400 cycles of 125-cycle seconds", data));
  read(PPS_RESIDUAL, data);
  read(PPS_SEC_LO, data);
  read(PPS_SEC_HI, data);

  // Width longer than a second skips carries
  write_ok(PPS_WIDTH, 32'd300);
  idle(700);
  read(PPS_SKIPPED, data);
  if (data == 0) fail("no skipped carries with the pulse longer than a second");

  // A carry under a pulse that outlives its enable is not a skip
  while (pps) @(negedge clk);
  while (!pps) @(negedge clk);
  write_ok(PPS_CTRL, 32'h0);
  edges_before = model.pps_skipped;
  idle(280);
  if (model.pps_skipped != edges_before) fail("a carry with PPS disabled counted as skipped");
  read(PPS_SKIPPED, data);
  write_ok(PPS_CTRL, 32'h1);
  write_ok(PPS_WIDTH, 32'd30);

  // Sets and steps across a boundary make no edge
  for (int round = 0; round < 30; round++) begin
    increment_ns = 1 + draw_below(15);
    write_ok(TOD_INCR_NS, 32'(increment_ns));
    write_ok(TOD_INCR_FRAC, draw());
    write_ok(TOD_RATE, draw_below(2) == 0 ? 32'h0 : 32'(draw()));
    load_shadow(draw_below(1000), 1000 - 1 - draw_below(40), draw());
    case (draw_below(4))
      0: write_ok(TOD_COMMIT, 32'h1);
      1: write_ok(TOD_COMMIT, 32'h2);
      2: begin
        offset = longint'(draw_below(80 * 65536)) - 40 * 65536;
        servo_step(offset);
      end
      default: begin
        // Slew across a boundary
        write_ok(TOD_SLEW_LO, 32'(draw_below(200 * 65536)));
        write_ok(TOD_SLEW_HI, 32'h0);
        write_ok(TOD_SLEW_RATE, 32'(1 + draw_below(increment_ns << 31)));
        write_ok(TOD_SLEW_COMMIT, 32'h1);
      end
    endcase
    if (draw_below(6) == 0) write_ok(PPS_CTRL, 32'(draw_below(2)));
    idle(int'(draw_below(150)));
    if (u_tod.slew_busy) write_ok(TOD_SLEW_COMMIT, 32'h2);
    write_ok(PPS_CTRL, 32'h1);
    read(PPS_RESIDUAL, data);
    read(PPS_SEC_LO, data);
  end

  // Large addends give residuals of 16 ns and more, which saturate
  write_ok(TOD_INCR_NS, 32'hF);
  write_ok(TOD_INCR_FRAC, 32'hFFFF_FFFF);
  write_ok(TOD_RATE, 32'h7FFF_FFFF);
  write_ok(PPS_CTRL, 32'h0);
  write_ok(PPS_WIDTH, 32'd5);
  idle(40);
  write_ok(PPS_CTRL, 32'h1);
  set_time(48'd3, 64'd999, 64'hF000);
  idle(10);
  if (pps_fine != 20'hF_FFFF) fail($sformatf("residual %05h after a 16.4 ns overshoot", pps_fine));
  edges_before = model.pps_count;
  idle(600);
  if (model.pps_count == edges_before) fail("no edges with the largest addend");
  read(PPS_COUNT, data);
  end_test();
endtask

task automatic run_tests(string test);
  if (test == "all" || test == "apb") test_apb();
  if (test == "all" || test == "irq") test_irq();
  if (test == "all" || test == "reset") test_reset();
  if (test == "all" || test == "advance") test_advance();
  if (test == "all" || test == "set_step") test_set_step();
  if (test == "all" || test == "slew") test_slew();
  if (test == "all" || test == "pps") test_pps();
endtask
