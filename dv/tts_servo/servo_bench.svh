// Servo bench: driver and cycle scoreboard

class ServoBench;
  virtual servo_if vif;
  ServoModel model;
  ServoRng rng;
  ServoPlant plant;
  servo_in_t in;
  longint cycle;
  int seed;
  string test_name;
  int errors;
  string first_error;
  tts_reg_rsp_t last_rsp;
  int events[EV_COUNT];
  int dco_loads;
  int steps_seen;
  longint last_step_offset;
  longint last_event[3];
  longint last_access;
  longint pulse_missing_cycle;

  function new(virtual servo_if vif);
    this.vif = vif;
    if (!$value$plusargs("seed=%d", seed)) seed = 20261221;
    rng = new(64'(seed));
    model = new();
    cycle = 0;
    errors = 0;
    first_error = "";
    in = '{default: '0};
    in.second = 30'd1_000_000_000;
    in.second_next = 30'd1_000_000_000;
    clear_counts();
  endfunction

  function void clear_counts();
    for (int i = 0; i < EV_COUNT; i++) events[i] = 0;
    dco_loads  = 0;
    steps_seen = 0;
  endfunction

  function void fail(string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= 10) $display("- %s: cycle %0d: %s", test_name, cycle, reason);
  endfunction

  function void check(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  // Drive one cycle, check the register answer in it and every output after it
  task tick();
    tts_reg_rsp_t expected;
    vif.rst_n = in.rst_n;
    vif.reg_setup = in.setup;
    vif.reg_req = in.req;
    vif.dmtd_valid = in.dmtd_valid;
    vif.dmtd_result = in.dmtd_result;
    vif.dmtd_lost = in.dmtd_lost;
    vif.dmtd_mismatch = in.dmtd_mismatch;
    vif.pulse_valid = in.pulse_valid;
    vif.pulse_stamp = in.pulse_stamp;
    vif.second = in.second;
    // Announce a change of S as a TOD_SECOND write does, with a zero value outside a write
    vif.second_write = in.second_next != in.second;
    vif.second_wdata = in.second_next != in.second ? in.second_next : '0;
    #1;
    expected = model.respond(in);
    last_rsp = vif.reg_rsp;
    if (vif.reg_rsp !== expected) begin
      fail($sformatf(
           "register answer at 0x%03h: refused %0b data 0x%08h, model %0b 0x%08h",
           in.req.addr,
           vif.reg_rsp.refused,
           vif.reg_rsp.rdata,
           expected.refused,
           expected.rdata
           ));
    end
    compare_strobes();
    if (plant != null) plant.advance(vif.dco_word, vif.rate, vif.rate_enable);

    @(posedge vif.clk);
    model.clock(in, cycle);
    in.second = in.second_next;
    #1;
    cycle++;
    compare_outputs();

    in.setup = '0;
    in.req = '0;
    in.dmtd_valid = 0;
    in.pulse_valid = 0;
  endtask

  // Check the strobes that follow this cycle's inputs, the reset and the second length among them
  function void compare_strobes();
    bit dco_now;
    bit pulse_missing;
    bit step_now;
    model.strobes(in, dco_now, pulse_missing, step_now);
    if (vif.dco_valid !== dco_now) begin
      fail($sformatf(
           "DCO valid %0b with reset input %0b, model %0b", vif.dco_valid, in.rst_n, dco_now));
    end
    if (vif.irq[EV_PULSE_MISSING] !== pulse_missing) begin
      fail($sformatf("pulse missing %0b, model %0b", vif.irq[EV_PULSE_MISSING], pulse_missing));
    end
    if (vif.step_valid !== step_now || vif.irq[EV_STEP] !== step_now) begin
      fail($sformatf(
           "step %0b and its event %0b, model %0b", vif.step_valid, vif.irq[EV_STEP], step_now));
    end
    if (vif.irq[EV_PULSE_MISSING] === 1'b1) begin
      events[EV_PULSE_MISSING]++;
      pulse_missing_cycle = cycle;
    end
    if (vif.dco_valid === 1'b1) dco_loads++;
    if (vif.step_valid === 1'b1) begin
      events[EV_STEP]++;
      steps_seen++;
      last_step_offset = vif.step_offset;
      if (plant != null) plant.phase += real'(vif.step_offset);
    end
  endfunction

  // Check the registered outputs after the clock edge
  function void compare_outputs();
    if (vif.dco_word !== DCO_W'(model.dco_word) || vif.dco_valid !== model.dco_valid) begin
      fail($sformatf(
           "DCO word %0d valid %0b, model %0d %0b",
           vif.dco_word,
           vif.dco_valid,
           model.dco_word,
           model.dco_valid
           ));
    end
    if (vif.rate !== OUT_W'(model.out) || vif.rate_enable !== model.rate_enable()) begin
      fail($sformatf(
           "rate %0d enable %0b, model %0d %0b",
           vif.rate,
           vif.rate_enable,
           model.out,
           model.rate_enable()
           ));
    end
    if (vif.step_offset !== OFFSET_W'(model.step_offset)) begin
      fail($sformatf("step offset %0d, model %0d", vif.step_offset, model.step_offset));
    end
    if (vif.irq[EV_HOLD_LEFT:0] !== model.irq[EV_HOLD_LEFT:0]) begin
      fail($sformatf(
           "interrupt events %05b, model %05b", vif.irq[EV_HOLD_LEFT:0], model.irq[EV_HOLD_LEFT:0]
           ));
    end
    for (int i = 0; i <= EV_HOLD_LEFT; i++) if (vif.irq[i] === 1'b1) events[i]++;
  endfunction

  task run_cycles(longint count);
    for (longint i = 0; i < count; i++) tick();
  endtask

  // Reset the unit for a number of cycles
  task core_reset(int length = 4);
    in.rst_n = 0;
    run_cycles(length);
    in.rst_n = 1;
  endtask

  // Register port, driven as the APB slave drives it: a setup cycle, one access cycle, then an idle
  // cycle
  task access (bit write, bit [11:0] addr, bit [31:0] data, output bit refused,
               output bit [31:0] rdata);
    tts_reg_req_t request;
    request = '{write: write, read: !write, addr: addr, wdata: write ? data : 32'(rng.next64())};
    in.setup = request;
    tick();
    in.req = request;
    last_access = cycle;
    tick();
    refused = last_rsp.refused;
    rdata   = last_rsp.rdata;
    tick();
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data);
    bit refused;
    bit [31:0] rdata;
    access (1, addr, data, refused, rdata);
    if (refused) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task try_write(bit [11:0] addr, bit [31:0] data, output bit refused);
    bit [31:0] rdata;
    access (1, addr, data, refused, rdata);
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit refused;
    access (0, addr, 0, refused, data);
    if (refused) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  // Write a setting that an update reads, between updates
  task write_setting(bit [11:0] addr, bit [31:0] data);
    while (model.pending) tick();
    write_reg(addr, data);
  endtask

  task wait_idle();
    while (model.pending) tick();
  endtask

  // Updates of each source
  task dmtd_result(longint average, bit average_valid = 1);
    logic [191:0] filler;
    filler = {rng.next64(), rng.next64(), rng.next64()};
    in.dmtd_valid = 1;
    in.dmtd_result = filler[$bits(tts_dmtd_result_t)-1:0];
    in.dmtd_result.average_valid = average_valid;
    in.dmtd_result.average = UNWRAP_W'(average);
    last_event[SRC_DMTD] = cycle;
    tick();
  endtask

  task pulse_stamp(longint time_error);
    longint period;
    longint folded;
    period = longint'(in.second) <<< 16;
    folded = time_error % period;
    if (folded < 0) folded += period;
    in.pulse_valid = 1;
    in.pulse_stamp.sec = SEC_W'(rng.next64());
    in.pulse_stamp.ns = NS_W'(folded >>> 16);
    in.pulse_stamp.frac = 16'(folded);
    last_event[SRC_PULSE] = cycle;
    tick();
  endtask

  task fw_error(longint error);
    write_reg(SERVO_FW_ERROR_LO, error[31:0]);
    write_reg(SERVO_FW_ERROR_HI, {16'h0, error[47:32]});
    last_event[SRC_FIRMWARE] = last_access + 1;
  endtask

  // Run until the update in flight has been committed and its output shown
  task settle();
    wait_idle();
    tick();
  endtask

  function int state();
    return model.state;
  endfunction

  task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read_reg(addr, data);
    if (data !== expected)
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task expect_state(int expected, string what);
    bit [31:0] data;
    read_reg(SERVO_STATE, data);
    if (data[1:0] != 2'(expected)) begin
      fail($sformatf("%s: state %0d, expected %0d", what, data[1:0], expected));
    end
  endtask
endclass
