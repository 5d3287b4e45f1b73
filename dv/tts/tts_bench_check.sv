// Bench self-check without the design

`timescale 1ns / 1fs

module tts_bench_check;
  import tts_bench_pkg::*;

  tts_if pins ();
  mrl_apb_if apb (.clk(pins.clk));

  int errors;

  function void expect_true(bit condition, string text);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("  tts.bench: error: %s", text);
    end
  endfunction

  // Clock models: reference jitter, helper ratio, oscillator offset and gain
  task check_clocks();
    TtsOscillator osc;
    TtsGridClock ref_clock;
    TtsGridClock helper;
    real jitter_sum;
    real jitter_square;
    real rms;
    real helper_period;
    real local_offset;
    longint start_edges;
    real start_time;
    errors = 0;
    osc = new(pins, 64'd11);
    osc.offset = 10.0e-6;
    osc.gain = 1.0e-10;
    osc.noise = 1.0e-8;
    ref_clock = new(pins, 0, "reference", 8.0, 1.0, 0.010, 64'd12);
    helper = new(pins, 1, "helper", TtsEnv::helper_period(10), 0.3, 0.0, 64'd13);
    pins.dco_word = 24'sd100000;
    fork
      osc.run(0.5);
      ref_clock.run();
      helper.run();
    join_none
    #1000.0;
    start_edges = osc.edges;
    start_time  = osc.rise_of(osc.edges - 1);
    #200000.0;
    jitter_sum = 0.0;
    jitter_square = 0.0;
    for (longint e = ref_clock.edges - 8000; e < ref_clock.edges; e++) begin
      jitter_sum += ref_clock.rise_of(e) - ref_clock.ideal_of(e);
      jitter_square += (ref_clock.rise_of(e) - ref_clock.ideal_of(e)) ** 2;
    end
    rms = $sqrt(jitter_square / 8000.0);
    helper_period = (helper.rise_of(helper.edges - 1) - helper.rise_of(helper.edges - 6001)) /
        6000.0;
    local_offset =
        8.0 * real'(osc.edges - start_edges) / (osc.rise_of(osc.edges - 1) - start_time) - 1.0;
    $display(
        "  tts.bench_clocks: reference jitter %.2f ps RMS, mean %.2f ps; helper period %.9f ns, N/(N+1) gives %.9f; local offset %.4f ppm for 20 ppm",
        rms * 1000.0, jitter_sum / 8.0, helper_period, 8.0 * 1025.0 / 1024.0, local_offset * 1.0e6);
    expect_true(rms > 0.009 && rms < 0.011, "reference jitter RMS");
    expect_true(helper_period > 8.0078125 - 1.0e-6 && helper_period < 8.0078125 + 1.0e-6,
                "helper period");
    expect_true(local_offset > 19.9e-6 && local_offset < 20.1e-6,
                "oscillator offset with the DCO word");
    if (errors == 0) $display("PASS tts.bench_clocks");
    else $display("FAIL tts.bench_clocks: clock model out of bounds");
  endtask

  // One model cycle with an optional write that completes in it
  function automatic void step(TtsModel model, bit write = 0, bit [11:0] address = 0,
                               bit [31:0] data = 0, bit refused = 0, bit mark = 0);
    core_sample_t s;
    s = '{default: 0};
    s.rst_n = 1;
    s.prdata = 0;
    s.pready = write;
    s.pslverr = refused;
    s.psel = write;
    s.penable = write;
    s.pwrite = write;
    s.paddr = address;
    s.pwdata = data;
    s.pstrb = 4'hF;
    s.tx_mark = mark;
    model.cycle(s);
  endfunction

  function automatic void run_to(TtsModel model, longint cycle_index);
    while (model.cycle_index < cycle_index) step(model);
  endfunction

  // Time-of-day model against cycles and values worked out by hand from the specification
  task check_model();
    TtsModel model;
    TtsServoModel servo;
    stamp_t stamp;
    errors = 0;
    model = new();
    model.check_outputs = 0;
    model.state_in_reset = 0;

    // The addend resets to 0, so T(1) is still 0 and T(c) is 8 (c - 1) ns; a write in cycle 1
    // holds from cycle 2, and the carry comes in cycle 126
    step(model);
    step(model, 1, TOD_SECOND, 32'd1000);
    expect_true(model.now.ns == 8 && model.now.sec == 0, "T(2) is 8 ns");
    run_to(model, 126);
    expect_true(model.now.sec == 1 && model.now.ns == 0, $sformatf(
                "T(126) %0d s %0d ns", model.now.sec, model.now.ns));
    expect_true(!model.pps, "no edge with PPS disabled");

    // PPS enabled from cycle 127, width 3: high in cycles 251 to 253
    step(model, 1, PPS_CTRL, 32'h1);
    step(model, 1, PPS_WIDTH, 32'd3);
    run_to(model, 251);
    expect_true(model.pps && model.pps_count == 1 && model.residual == 0, "edge in cycle 251");
    run_to(model, 253);
    expect_true(model.pps, "high in cycle 253");
    run_to(model, 254);
    expect_true(!model.pps, "low in cycle 254");

    // Half a nanosecond more from cycle 256: 40 + 8.5 n reaches 1000.5 at n = 113
    step(model, 1, TOD_INCR_FRAC, 32'h8000_0000);
    expect_true(model.now.ns == 32, "T(255) is 32 ns");
    run_to(model, 368);
    expect_true(!model.pps && model.now.ns == 992, $sformatf("T(368) %0d ns", model.now.ns));
    run_to(model, 369);
    expect_true(model.pps && model.now.sec == 3 && model.residual == 20'h0_8000, $sformatf(
                "edge in cycle 369 with residual 0x%05h", model.residual));

    // A commit in cycle 401 acts on T(403) = T(402) + A + D
    run_to(model, 400);
    step(model, 1, TOD_SHADOW_NS, 32'd100);
    step(model, 1, TOD_COMMIT, 32'h2);
    expect_true(model.now.ns == 281 && model.now.frac == 0, $sformatf("T(402) %0d ns", model.now.ns
                ));
    step(model);
    expect_true(model.now.ns == 389 && model.now.frac == 32'h8000_0000, $sformatf(
                "T(403) %0d ns", model.now.ns));

    // A refused commit changes nothing
    step(model, 1, TOD_COMMIT, 32'h3, 1);
    step(model, 1, TOD_SECOND, 32'd999, 1);
    expect_true(model.second_length() == 1000, "second after a refused write");

    // A slew of 1 ns at 0.25 ns a cycle adds four quarters from A(c+2)
    step(model, 1, TOD_SLEW_LO, 32'd65536);
    step(model, 1, TOD_SLEW_RATE, 32'h4000_0000);
    step(model, 1, TOD_SLEW_COMMIT, 32'h1);
    expect_true(model.slew_remain == 64'sd1 <<< 32, "Q after the start");
    expect_true(model.addend == 38'h8_8000_0000, "A(c+1) without the slew");
    step(model);
    expect_true(model.addend == 38'h8_C000_0000, "A(c+2) with a quarter");
    repeat (4) step(model);
    expect_true(
        model.slew_remain == 0 && model.slew_done_cycles.size() == 1 && model.addend == 38'h8_8000_0000,
        "slew used up");

    // A transmit stamp with a delay of -2 ns borrows a second. It takes TX_DELAY of the cycle after
    // the mark and enters the FIFO three cycles after the mark.
    step(model, 1, TS_CTRL, 32'h0000_0101);
    step(model, 1, TX_DELAY, 32'hFFFE_0000);
    model.now = '{sec: 48'd7, ns: 30'd0, frac: 32'h0001_8000};
    step(model, 0, 0, 0, 0, 1);
    repeat (3) step(model);
    expect_true(model.tx_expected.size() == 1, "one transmit stamp");
    if (model.tx_expected.size() == 1) begin
      stamp = model.tx_expected.pop_back();
      expect_true(stamp.sec == 6 && stamp.ns == 998 && stamp.frac == 16'h0001 && stamp.seq == 0,
                  $sformatf("stamp %0d s %0d ns %0d/65536", stamp.sec, stamp.ns, stamp.frac));
    end
    step(model, 1, TS_CTRL, 32'h0000_0100);
    step(model, 0, 0, 0, 0, 1);
    repeat (3) step(model);
    expect_true(model.tx_expected.size() == 0, "no stamp with the transmit source disabled");

    // Servo filter: P = (Kp e) >> s, J += (Ki e) >> s, limits and anti-windup
    servo = new(model);
    model.regs[SERVO_KP] = {10'h0, 6'd2, 16'd12};
    model.regs[SERVO_KI] = {10'h0, 6'd1, 16'd8};
    model.regs[SERVO_OUT_LIMIT] = 32'd100;
    model.regs[SERVO_INT_LIMIT] = 32'd50;
    model.regs[SERVO_COUNTS] = 32'h0002_0202;
    model.regs[SERVO_LOCK_THRESHOLD] = 32'd10;
    model.regs[SERVO_UNLOCK_THRESHOLD] = 32'd20;
    servo.start();
    void'(servo.update(-7, 1));
    expect_true(servo.out == -21 - 1 && servo.integ == -28, $sformatf(
                "out %0d integ %0d", servo.out, servo.integ));
    void'(servo.update(1_000_000, 1));
    expect_true(servo.out == 100 && servo.integ == -28, $sformatf(
                "clamped out %0d integ %0d", servo.out, servo.integ));
    if (errors == 0) $display("PASS tts.bench_model");
    else $display("FAIL tts.bench_model: model differs from hand values");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "bench_model";
    if (name == "bench_clocks") check_clocks();
    else check_model();
    $finish;
  end
endmodule
