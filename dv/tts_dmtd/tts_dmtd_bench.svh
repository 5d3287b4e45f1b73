// DDMTD bench: clocks, configuration and scoring

localparam real PERIOD_NS = 8.0;
localparam real LOCAL_FIRST_RISE = 1.000_137_9;
localparam real HELPER_FIRST_RISE = 0.500_271_3;

localparam logic [11:0] ADDR_CTRL = 12'h400;
localparam logic [11:0] ADDR_STATUS = 12'h404;
localparam logic [11:0] ADDR_PHASE = 12'h408;
localparam logic [11:0] ADDR_DELTA = 12'h40C;
localparam logic [11:0] ADDR_AVERAGE_LO = 12'h410;
localparam logic [11:0] ADDR_AVERAGE_HI = 12'h414;
localparam logic [11:0] ADDR_REF_PERIOD = 12'h418;
localparam logic [11:0] ADDR_LOCAL_PERIOD = 12'h41C;
localparam logic [11:0] ADDR_LOST_COUNT = 12'h420;

class DmtdBench;
  virtual tts_dmtd_if vif;
  DmtdRng rng;
  DmtdClock local_clock;
  DmtdClock ref_clock;
  DmtdClock helper_clock;
  DmtdRegs regs;
  DmtdMonitor monitor;
  int errors;
  string first_error;
  int k_now;
  int m_now;
  int glitch_now;
  real n_helper;

  function new(virtual tts_dmtd_if vif);
    longint unsigned seed;
    this.vif = vif;
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd20261221;
    rng = new(seed);
    regs = new(vif);
    monitor = new(vif);
    errors = 0;
    first_error = "";
  endfunction

  function void error(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("  tts_dmtd: error at %0.3f us: %s", $realtime / 1000.0, message);
  endfunction

  function void note(string name, string message);
    $display("  tts_dmtd.%s: %s", name, message);
  endfunction

  // Helper period for a helper at f * n / (n + 1)
  static function real helper_period(real n);
    return PERIOD_NS * (n + 1.0) / n;
  endfunction

  // Helper cycles in nanoseconds
  function real helper_cycles(real count);
    return count * helper_clock.get_period();
  endfunction

  // Start the three clocks with the reference a phase after the local clock, hold both resets
  // for a few cycles and release them
  task start(int k, real phase, real offset);
    k_now = k;
    m_now = 0;
    n_helper = real'(1 << k);
    local_clock = new(vif, CLOCK_LOCAL, PERIOD_NS / (1.0 + offset), LOCAL_FIRST_RISE, rng.next64());
    ref_clock = new(vif, CLOCK_REF, PERIOD_NS, LOCAL_FIRST_RISE + phase * PERIOD_NS + PERIOD_NS,
                    rng.next64());
    helper_clock = new(vif, CLOCK_HELPER, helper_period(n_helper), HELPER_FIRST_RISE, rng.next64());
    fork
      local_clock.run();
      ref_clock.run();
      helper_clock.run();
      monitor.run();
    join_none
    vif.rst_n = 1'b0;
    vif.dmtd_rst_n = 1'b0;
    repeat (8) @(posedge vif.clk);
    @(negedge vif.clk) vif.rst_n = 1'b1;
    @(negedge vif.clk_dmtd) vif.dmtd_rst_n = 1'b1;
    repeat (4) @(posedge vif.clk);
  endtask

  // Set the helper for a given divide, which the unit expects to be 2^k
  function void set_helper(real n);
    n_helper = n;
    helper_clock.set_period(helper_period(n));
  endfunction

  function logic [31:0] ctrl_word(bit enable, int k, int m, int glitch);
    return {8'd0, 8'(glitch), 4'(m), 3'd0, 5'(k), 3'd0, enable};
  endfunction

  task write_expect(logic [11:0] addr, logic [31:0] data, bit refuse, string what);
    bit refused;
    regs.write(addr, data, refused);
    if (refused != refuse)
      error($sformatf(
            "%s: write of 0x%08h to 0x%03h %s", what, data, addr, refused ? "refused" : "accepted"
            ));
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    bit refused;
    regs.read(addr, value, refused);
    if (refused || value !== expected)
      error($sformatf(
            "%s: read of 0x%03h gave 0x%08h%s, expected 0x%08h",
            what,
            addr,
            value,
            refused ? " refused" : "",
            expected
            ));
  endtask

  // Write the fields with the DDMTD disabled, then enable it
  task configure(int k, int m, int glitch);
    write_expect(ADDR_CTRL, ctrl_word(1'b0, k, m, glitch), 1'b0, "configure");
    write_expect(ADDR_CTRL, ctrl_word(1'b1, k, m, glitch), 1'b0, "enable");
    k_now = k;
    m_now = m;
    glitch_now = glitch;
  endtask

  task disable_unit();
    write_expect(ADDR_CTRL, ctrl_word(1'b0, k_now, m_now, glitch_now), 1'b0, "disable");
  endtask

  // Wait for a number of further results, at most a number of beats
  task wait_results(int count, real beats);
    int  target;
    real limit;
    target = monitor.records.size() + count;
    limit  = $realtime + beats * helper_cycles(n_helper + 1.0) + 2000.0;
    while (monitor.records.size() < target && $realtime < limit) #(PERIOD_NS * 16.0);
    if (monitor.records.size() < target)
      error($sformatf(
            "%0d of %0d results within %0.1f beats",
            monitor.records.size() - target + count,
            count,
            beats
            ));
  endtask

  task wait_beats(real beats);
    #(beats * helper_cycles(n_helper + 1.0));
  endtask

  // True phase at a time, in cycles: how far the reference edge comes after the local edge
  function real true_phase(real at);
    return DmtdModel::wrap_cycles(local_clock.phase_at(at) - ref_clock.phase_at(at));
  endfunction

  // Error of a result's phase against the truth at its arrival, in cycles
  function real phase_error(dmtd_record_t record);
    return DmtdModel::wrap_cycles(
        DmtdModel::phase_cycles(record.result.phase) - true_phase(record.time_ns));
  endfunction

  // Results from an index on
  function void slice(int from, ref dmtd_record_t run[$]);
    run.delete();
    for (int i = from; i < monitor.records.size(); i++) run.push_back(monitor.records[i]);
  endfunction

  task check_run(string what, int from, int m);
    dmtd_record_t run[$];
    string problem;
    slice(from, run);
    problem = DmtdModel::check_run(run, m);
    if (problem != "") error($sformatf("%s: %s", what, problem));
  endtask

  task finish(string name);
    if (errors > 0) $display("FAIL tts_dmtd.%s: %0d errors, first: %s", name, errors, first_error);
    else $display("PASS tts_dmtd.%s", name);
  endtask

  `include "tts_dmtd_tests.svh"

  task run(string test);
    case (test)
      "phase_sweep": test_phase_sweep();
      "averaging": test_averaging();
      "periods": test_periods();
      "lost_ref": test_lost(CLOCK_REF);
      "lost_local": test_lost(CLOCK_LOCAL);
      "mismatch": test_mismatch();
      "local_range": test_local_range();
      "k_range": test_k_range();
      "glitch": test_glitch();
      "reset_helper": test_reset_helper();
      "reset_core": test_reset_core();
      "reset_core_start": test_reset_core_start();
      "registers": test_registers();
      "handshake": test_handshake();
      "quick_reenable": test_quick_reenable();
      "reset_flags": test_reset_flags();
      "fields_after_disable": test_fields_after_disable();
      "restart_in_flight": test_restart_in_flight();
      default: error($sformatf("no test named %s", test));
    endcase
    finish(test);
  endtask
endclass
