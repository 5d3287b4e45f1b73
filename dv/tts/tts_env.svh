// Bench environment

typedef struct {
  longint ref_edge;
  bit ref_ok;
} rx_pending_t;

typedef struct {real at;} pulse_pending_t;

typedef struct {
  longint cycle;
  real start;
} departure_t;

typedef struct {
  bit [23:0] word;
  longint cycle;
} dco_event_t;

typedef class TtsMaster;

class TtsEnv;
  virtual tts_if vif;
  virtual mrl_apb_if bus_vif;
  TtsRng rng;
  TtsOscillator osc;
  TtsGridClock ref_clock;
  TtsGridClock helper;
  TtsModel model;
  TtsServoModel servo;
  TtsStampBoard board;
  TtsFirmware fw;
  TtsMaster master;
  string test_name;
  int errors;
  longint checks;
  longint begin_cycle;
  real begin_time;

  // Reset and mark bookkeeping
  longint cycle;
  longint core_release_cycle;
  longint ref_release_edge;
  int rx_seq;
  int pulse_seq;
  bit [31:0] pulse_corr;
  rx_pending_t rx_pending[$];
  pulse_pending_t pulse_pending[$];
  departure_t departures[$];
  longint rx_counted;
  longint rx_ignored;
  longint pulse_counted;
  longint pulse_ignored;
  dco_event_t dco_events[$];
  int rx_seq_of_edge[longint];
  bus_event_t bus_log[$];
  bit trace_bus;

  function new(virtual tts_if pins, virtual mrl_apb_if apb_pins, longint unsigned seed);
    vif = pins;
    bus_vif = apb_pins;
    rng = new(seed);
    osc = new(pins, seed ^ 64'h0123_4567_89AB_CDEF);
    ref_clock = new(pins, 0, "reference", NOMINAL_PERIOD_NS, 1.234567, 0.010,
                    seed ^ 64'h5555_AAAA_0000_1111);
    helper =
        new(pins, 1, "helper", helper_period(10), 0.345678, 0.0, seed ^ 64'h0F0F_F0F0_1234_4321);
    model = new();
    servo = new(model);
    board = new(model);
    fw = new(pins, apb_pins);
    fw.board = board;
    errors = 0;
    checks = 0;
    cycle = 0;
    core_release_cycle = 0;
    ref_release_edge = 0;
    rx_seq = 0;
    pulse_seq = 0;
    pulse_corr = 0;
    rx_counted = 0;
    trace_bus = $test$plusargs("trace_bus");
    rx_ignored = 0;
    pulse_counted = 0;
    pulse_ignored = 0;
  endfunction

  static function real helper_period(int k);
    return NOMINAL_PERIOD_NS * real'((64'd1 << k) + 1) / real'(64'd1 << k);
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $display("  tts.%s: error: %s", test_name, text);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function void note(string text);
    $display("  tts.%s: %s", test_name, text);
  endfunction

  // Pins of the cycle that the present rising edge ends
  function core_sample_t sample ();
    core_sample_t s;
    s.rst_n = vif.rst_n;
    s.psel = bus_vif.psel;
    s.penable = bus_vif.penable;
    s.pwrite = bus_vif.pwrite;
    s.paddr = bus_vif.paddr;
    s.pwdata = bus_vif.pwdata;
    s.pstrb = bus_vif.pstrb;
    s.prdata = bus_vif.prdata;
    s.pready = bus_vif.pready;
    s.pslverr = bus_vif.pslverr;
    s.tx_mark = vif.tx_mark;
    s.pps = vif.pps;
    s.pps_fine = vif.pps_fine;
    s.tod_sec = vif.tod_sec;
    s.tod_ns = vif.tod_ns;
    s.tod_valid = vif.tod_valid;
    s.irq = vif.irq;
    s.dco_word = vif.dco_word;
    s.dco_valid = vif.dco_valid;
    s.probe_bound = vif.probe_bound === 1'b1;
    s.servo_rate = vif.servo_rate;
    s.servo_step = vif.servo_step;
    s.servo_step_offset = vif.servo_step_offset;
    return s;
  endfunction

  // Called on every rising edge of i_clk, before the design's registers change
  virtual function void core_edge();
    core_sample_t s;
    longint rising;
    real t_start;
    real t_end;
    rising = osc.edges - 1;
    cycle  = rising;
    if (rising < 1) return;
    t_start = osc.rise_of(rising - 1);
    t_end = osc.rise_of(rising);
    s = sample ();
    if (trace_bus && (s.psel || s.pready === 1'b1 || s.prdata !== 32'h0))
      $display(
          "  bus cycle %0d: psel %b penable %b pwrite %b paddr 0x%03h pwdata 0x%08h pready %b prdata 0x%08h pslverr %b",
          rising - 1,
          s.psel,
          s.penable,
          s.pwrite,
          s.paddr,
          s.pwdata,
          s.pready,
          s.prdata,
          s.pslverr
      );
    if (model.cycle_index != rising - 1) model.cycle_index = rising - 1;

    // Events of this cycle, in local time of this cycle
    resolve_marks(rising - 1, t_start, t_end, s.rst_n);
    if (s.tx_mark && s.rst_n) departures.push_back('{rising - 1, t_start});
    if (master != null) master.core_cycle(t_start, model);

    model.cycle(s);
    while (model.tx_expected.size() > 0) begin
      expect_t item;
      item.source = 2'd0;
      item.exact = 1;
      item.stamp = model.tx_expected.pop_front();
      item.seq = item.stamp.seq;
      item.cycle = rising - 1;
      board.expect_stamp(item);
    end
    while (model.errors.size() > 0) fail(model.errors.pop_front());
    while (model.bus_events.size() > 0) begin
      bus_event_t item;
      item = model.bus_events.pop_front();
      if (item.write && !item.error && {item.address[11:2], 2'b00} == PULSE_CORR)
        pulse_corr = item.data;
      bus_log.push_back(item);
      if (bus_log.size() > 256) void'(bus_log.pop_front());
    end

    // Core reset empties the FIFO and restarts the numbering
    if (!s.rst_n) begin
      board.flush();
      rx_seq = 0;
      pulse_seq = 0;
      pulse_corr = 0;
      core_release_cycle = rising;
      rx_pending.delete();
      pulse_pending.delete();
    end
    if (s.dco_valid === 1'b1) dco_events.push_back('{s.dco_word, rising - 1});
  endfunction

  // Turn receive and pulse arrivals inside this cycle into expectations
  function void resolve_marks(longint c, real t_start, real t_end, bit rst_n);
    real fraction;
    expect_t item;
    for (int i = 0; i < rx_pending.size(); i++) begin
      real t;
      if (ref_clock.edges <= rx_pending[i].ref_edge) continue;
      t = ref_clock.rise_of(rx_pending[i].ref_edge);
      if (t >= t_end) continue;
      if (rx_pending[i].ref_ok && rst_n && c >= core_release_cycle + 4 && model.regs[TS_CTRL][1]) begin
        fraction = (t - t_start) / (t_end - t_start);
        item.source = 2'd1;
        item.seq = 8'(rx_seq);
        item.exact = 0;
        item.truth = model.local_time(fraction);
        item.truth.ns += real'(TtsModel::sign_extend(longint'(model.regs[RX_DELAY]), 32)) / 65536.0;
        item.cycle_ns = model.addend_ns();
        item.cycle = c;
        board.expect_stamp(item);
        rx_seq_of_edge[rx_pending[i].ref_edge] = rx_seq;
        rx_seq++;
        rx_counted++;
      end else rx_ignored++;
      rx_pending.delete(i);
      i--;
    end
    for (int i = 0; i < pulse_pending.size(); i++) begin
      real t;
      t = pulse_pending[i].at;
      if (t >= t_end) continue;
      // Every pulse outside the reset uses up the correction; the FIFO takes it only when enabled
      if (!rst_n || c < core_release_cycle + 4) pulse_ignored++;
      else if (!model.regs[TS_CTRL][2]) begin
        pulse_corr = 0;
        model.pulse_corr_known = 0;
        model.regs[PULSE_CORR] = 0;
      end else begin
        fraction = (t - t_start) / (t_end - t_start);
        item.source = 2'd2;
        item.seq = 8'(pulse_seq);
        item.exact = 0;
        item.truth = model.local_time(fraction);
        item.truth.ns += real'(TtsModel::sign_extend(
            longint'(model.regs[PULSE_DELAY]), 32
        ) + TtsModel::sign_extend(
            longint'(pulse_corr), 32
        )) / 65536.0;
        item.cycle_ns = model.addend_ns();
        item.cycle = c;
        board.expect_stamp(item);
        pulse_seq++;
        pulse_counted++;
        pulse_corr = 0;
        model.pulse_corr_known = 0;
        model.regs[PULSE_CORR] = 0;
      end
      pulse_pending.delete(i);
      i--;
    end
  endfunction

  // Start the clocks and the interrupt service, with every reset asserted
  task start();
    vif.rst_n = 0;
    vif.dmtd_rst_n = 0;
    vif.ref_rst_n = 0;
    vif.tx_mark = 0;
    vif.rx_mark = 0;
    vif.pps_in = 0;
    fw.apb.idle();
    fork
      osc.run(0.5);
      ref_clock.run();
      helper.run();
      fw.service();
    join_none
  endtask

  // Waits

  // Wait for rising edges of i_clk, resuming just after the monitor has run on the last one.
  // Most of a long wait is a plain delay, short by 0.1% and four cycles, because Verilator
  // wakes a class process that waits on an edge at every time step.
  task wait_cycles(longint count);
    longint target;
    longint coarse;
    target = cycle + count;
    coarse = count - 4 - count / 1000;
    if (coarse > 0) #(real'(coarse) * osc.nominal);
    #0.001;
    while (cycle < target) begin
      @(posedge vif.clk);
      #0.001;
    end
  endtask

  task wait_ns(real duration);
    if (duration > 0.0) #(duration);
  endtask

  task wait_ref_cycles(int count);
    repeat (count) @(posedge vif.clk_ref);
  endtask

  // Resets, each asserted and released just after a rising edge of its own clock

  task core_reset(int cycles);
    @(posedge vif.clk);
    #0.1;
    vif.rst_n = 0;
    repeat (cycles) @(posedge vif.clk);
    #0.1;
    vif.rst_n = 1;
  endtask

  task helper_reset(int cycles);
    if (!helper.running) begin
      vif.dmtd_rst_n = 0;
      #(cycles * helper.period);
      vif.dmtd_rst_n = 1;
      return;
    end
    @(posedge vif.clk_dmtd);
    #0.1;
    vif.dmtd_rst_n = 0;
    repeat (cycles) @(posedge vif.clk_dmtd);
    #0.1;
    vif.dmtd_rst_n = 1;
  endtask

  task ref_reset(int cycles);
    if (!ref_clock.running) begin
      vif.ref_rst_n = 0;
      #(cycles * ref_clock.period);
      vif.ref_rst_n = 1;
      ref_release_edge = ref_clock.edges;
      return;
    end
    @(posedge vif.clk_ref);
    #0.1;
    vif.ref_rst_n = 0;
    repeat (cycles) @(posedge vif.clk_ref);
    #0.1;
    vif.ref_rst_n = 1;
    ref_release_edge = ref_clock.edges;
  endtask

  // Assert all three resets and release them, the core last
  task reset_all();
    vif.rst_n = 0;
    vif.dmtd_rst_n = 0;
    vif.ref_rst_n = 0;
    wait_cycles(8);
    helper_reset(4);
    ref_reset(4);
    core_reset(4);
    wait_cycles(2);
  endtask

  // Marks

  // Drive a transmit mark high for one cycle
  task tx_mark();
    @(negedge vif.clk);
    vif.tx_mark = 1;
    @(negedge vif.clk);
    vif.tx_mark = 0;
  endtask

  // Drive a receive mark for the next rising edge of i_clk_ref and return that edge
  task rx_mark(output longint edge_index);
    @(negedge vif.clk_ref);
    edge_index = ref_clock.edges;
    rx_pending.push_back('{edge_index, vif.ref_rst_n === 1'b1 && edge_index > ref_release_edge + 10
                         });
    vif.rx_mark = 1;
    @(negedge vif.clk_ref);
    vif.rx_mark = 0;
  endtask

  // Raise i_pps_in at an absolute time and drop it after a width
  task pulse_at(real at, real width);
    if (at > $realtime) #(at - $realtime);
    pulse_pending.push_back('{$realtime});
    vif.pps_in = 1;
    #(width);
    vif.pps_in = 0;
  endtask

  // Clock settings

  function void set_helper_ratio(int k);
    helper.period = helper_period(k);
  endfunction

  // Phase of the reference edge after the latest local edge, in cycles, in [-1/2, 1/2)
  function real true_phase();
    longint rising;
    real t_local;
    real period;
    longint k;
    real phase;
    rising = osc.edges - 1;
    t_local = osc.rise_of(rising);
    period = t_local - osc.rise_of(rising - 1);
    k = longint'($floor((t_local - ref_clock.phase) / ref_clock.period + 0.5));
    phase = (ref_clock.grid_time(k) - t_local) / period;
    return wrap_cycle(phase);
  endfunction

  static function real wrap_cycle(real phase);
    return phase - $floor(phase + 0.5);
  endfunction

  // Move the local clock so that the reference edge comes a fraction of a cycle after it
  function void set_phase(real target);
    osc.shift(wrap_cycle(true_phase() - target) * osc.nominal);
  endfunction

  // Configure and enable the DDMTD
  task enable_dmtd(int k, int m, int glitch);
    fw.set(DMTD_CTRL, {8'h0, 8'(glitch), 4'(m), 3'h0, 5'(k), 3'h0, 1'b0});
    fw.set(DMTD_CTRL, {8'h0, 8'(glitch), 4'(m), 3'h0, 5'(k), 3'h0, 1'b1});
  endtask

  task disable_dmtd();
    bit [31:0] value;
    value = model.regs[DMTD_CTRL];
    value[0] = 0;
    fw.set(DMTD_CTRL, value);
  endtask

  // Wait for the next DDMTD result through DMTD_STATUS.SEQ and read it
  task next_result(output bit [7:0] seq, output real phase, output real delta, output bit timed_out,
                   input longint limit_cycles = 200000);
    bit [31:0] status;
    bit [31:0] value;
    bit [7:0] last;
    longint start;
    fw.get(DMTD_STATUS, status);
    last = status[15:8];
    start = cycle;
    timed_out = 0;
    do begin
      wait_cycles(20);
      fw.get(DMTD_STATUS, status);
      if (cycle - start > limit_cycles) begin
        timed_out = 1;
        return;
      end
    end while (status[15:8] == last);
    seq = status[15:8];
    fw.get(DMTD_PHASE, value);
    phase = real'(TtsModel::sign_extend(longint'(value[15:0]), 16)) / 65536.0;
    fw.get(DMTD_DELTA, value);
    delta = real'(TtsModel::sign_extend(longint'(value), 32)) / 65536.0;
  endtask

  // Servo state field
  task servo_state(output bit [31:0] state);
    fw.get(SERVO_STATE, state);
  endtask

  // Collect every failure of the bench's parts into the test
  function void collect();
    while (fw.failures.size() > 0) fail({"firmware: ", fw.failures.pop_front()});
    while (board.failures.size() > 0) fail({"stamps: ", board.failures.pop_front()});
    while (model.errors.size() > 0) fail(model.errors.pop_front());
  endfunction
endclass

// Upstream master with its own time of day, on the far end of an asymmetric link
class TtsMaster;
  TtsEnv env;
  real delay_to_slave;
  real delay_to_master;
  longint base_sec;
  real base_ns;
  bit track;
  real errors[$];

  function new(TtsEnv environment, real to_slave, real to_master, longint seconds,
               real nanoseconds);
    env = environment;
    delay_to_slave = to_slave;
    delay_to_master = to_master;
    base_sec = seconds;
    base_ns = nanoseconds;
    track = 0;
  endfunction

  // Master time at a bench time, in 10^9 ns seconds
  function local_time_t time_at(real t);
    local_time_t result;
    real total;
    longint whole;
    total = base_ns + t;
    whole = longint'($floor(total / 1.0e9));
    result.sec = base_sec + whole;
    result.ns = total - real'(whole) * 1.0e9;
    return result;
  endfunction

  // Core time minus master time at the start of every core cycle while tracking
  function void core_cycle(real t_start, TtsModel model);
    local_time_t master_time;
    local_time_t local_now;
    if (!track) return;
    master_time = time_at(t_start);
    local_now   = model.local_time(0.0);
    errors.push_back(
        real'(local_now.sec - master_time.sec) * 1.0e9 + local_now.ns - master_time.ns);
  endfunction

  // Send a timed frame: the receive mark lands on a reference edge, and t1 is the master's
  // departure time, one link delay earlier
  task send(output local_time_t departure, output longint edge_index);
    env.rx_mark(edge_index);
    wait (env.ref_clock.edges > edge_index);
    departure = time_at(env.ref_clock.ideal_of(edge_index) - delay_to_slave);
  endtask

  // Receive a frame that left the core at a bench time; returns the master's arrival time
  function local_time_t receive(real departure);
    return time_at(departure + delay_to_master);
  endfunction
endclass
