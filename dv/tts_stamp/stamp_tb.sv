// Timestamp unit testbench

module stamp_tb;
  import mrl_tts_pkg::*;
  import stamp_bench_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam int HISTORY = 1 << 16;
  localparam longint PERIOD_FS = 8_000_000;
  localparam longint START_FS = 100_000_000;
  localparam longint NOMINAL_ADDEND = 64'd8 <<< 32;
  localparam longint START_SEC = 1000;

  // Scenario, set before the clocks start
  real local_ppm = 0.0;
  real start_position = 0.3;
  real jitter_fs = 0.0;
  int dmtd_shift = 10;
  int glitch = 16;
  longint second_ns = 1_000_000_000;

  // Unit ports
  logic clk = 1'b0;
  logic clk_ref = 1'b0;
  logic clk_dmtd = 1'b0;
  logic rst_n = 1'b0;
  logic ref_rst_n = 1'b0;
  logic tx_mark = 1'b0;
  logic rx_mark = 1'b0;
  logic pps_in = 1'b0;
  tts_reg_req_t reg_setup = '0;
  tts_reg_req_t reg_req = '0;
  tts_reg_rsp_t reg_rsp;
  tts_time_t time_now = '0;
  logic [ADDEND_W:0] addend_now = '0;
  logic [NS_W-1:0] second = '0;
  logic dmtd_valid = 1'b0;
  tts_dmtd_result_t dmtd_result = '0;
  logic dmtd_enabled = 1'b0;
  logic [4:0] dmtd_k = 5'd10;
  logic dmtd_lost = 1'b1;
  logic pulse_valid;
  tts_time_t pulse_stamp;
  logic irq_ready;
  logic irq_overflow;
  logic irq_pulse_in;

  mrl_tts_stamp dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clk_ref     (clk_ref),
      .i_ref_rst_n   (ref_rst_n),
      .i_tx_mark     (tx_mark),
      .i_rx_mark     (rx_mark),
      .i_pps_in      (pps_in),
      .i_reg         (reg_req),
      .i_setup       (reg_setup),
      .o_rsp         (reg_rsp),
      .i_time        (time_now),
      .i_addend      (addend_now),
      .i_second      (second),
      .i_dmtd_valid  (dmtd_valid),
      .i_dmtd_result (dmtd_result),
      .i_dmtd_enabled(dmtd_enabled),
      .i_dmtd_k      (dmtd_k),
      .i_dmtd_lost   (dmtd_lost),
      .o_pulse_valid (pulse_valid),
      .o_pulse_stamp (pulse_stamp),
      .o_irq_ready   (irq_ready),
      .o_irq_overflow(irq_overflow),
      .o_irq_pulse_in(irq_pulse_in)
  );

  StampRng rng;
  StampRng edge_rng;
  string test_name;
  bit debug = 1'b0;
  int errors = 0;
  string first_error = "";
  bit clocks_on = 1'b0;

  // Record a failure, keeping the first message
  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 5) $display("  tts_stamp.%s: %s", test_name, message);
  endfunction

  // Wait until an absolute time in fs
  task automatic wait_until(real at_fs);
    longint at;
    at = longint'(at_fs);
    if (at <= $time) at = $time + 1;
    #(at - $time);
  endtask

  function automatic real jitter();
    return jitter_fs == 0.0 ? 0.0 : jitter_fs * edge_rng.gauss();
  endfunction

  // Clocks. The reference runs at the nominal period and the local clock is local_ppm faster.
  real local_period_fs;
  real helper_period_fs;

  initial begin : local_clock
    real ideal;
    wait (clocks_on);
    local_period_fs = real'(PERIOD_FS) / (1.0 + local_ppm * 1.0e-6);
    ideal = real'(START_FS);
    forever begin
      wait_until(ideal + jitter());
      clk = 1'b1;
      wait_until(ideal + local_period_fs / 2.0 + jitter());
      clk = 1'b0;
      ideal += local_period_fs;
    end
  end

  initial begin : reference_clock
    real ideal;
    wait (clocks_on);
    ideal = real'(START_FS) + (4.0 + start_position) * real'(PERIOD_FS) / (1.0 + local_ppm * 1.0e-6);
    forever begin
      wait_until(ideal + jitter());
      clk_ref = 1'b1;
      wait_until(ideal + real'(PERIOD_FS) / 2.0 + jitter());
      clk_ref = 1'b0;
      ideal += real'(PERIOD_FS);
    end
  end

  initial begin : helper_clock
    real ideal;
    wait (clocks_on);
    helper_period_fs = real'(PERIOD_FS) * real'((1 << dmtd_shift) + 1) / real'(1 << dmtd_shift);
    ideal = real'(START_FS) / 3.0;
    forever begin
      wait_until(ideal);
      clk_dmtd = 1'b1;
      wait_until(ideal + helper_period_fs / 2.0);
      clk_dmtd = 1'b0;
      ideal += helper_period_fs;
    end
  end

  // Local history by cycle
  longint cycle = 0;
  longint rise_fs[HISTORY];
  longint fall_fs[HISTORY];
  tod_t tod_history[HISTORY];
  longint addend_history[HISTORY];

  // Time of day model
  tod_t tod;
  longint addend = NOMINAL_ADDEND;
  longint addend_alternate = 0;
  longint step_request = 0;
  real step_rate = 0.0;

  // Core reset
  int reset_request = 0;
  int reset_left = 0;
  bit in_reset = 1'b1;
  longint release_cycle = 0;
  longint assert_cycle = -1000;

  logic [2:0] enable_at_release = 3'b000;
  bit release_write = 1'b0;

  // Transmit marks
  real tx_rate = 0.0;
  int tx_burst = 0;

  // DDMTD delivery
  typedef struct {
    longint at_fs;
    tts_dmtd_result_t result;
  } delivery_t;
  delivery_t delivery_queue[$];
  delivery_t delivered[$];
  int results_history[HISTORY];
  longint delivery_cycle = -1_000_000;
  int deliveries = 0;
  longint last_slope = 0;
  bit dmtd_hold = 1'b0;

  // Expected stamps and what was read back
  mark_t expected[3][$];
  int expected_seq[3];
  logic [2:0] enable = 3'b000;
  longint tx_delay = 0;
  longint rx_delay = 0;
  longint pulse_delay = 0;
  longint pulse_corr = 0;

  // Statistics
  int popped[3];
  int rx_fine = 0;
  int rx_fine_expected = 0;
  int rx_near_rise = 0;
  int rx_near_fall = 0;
  int rx_coarse = 0;
  real rx_worst = 0.0;
  real rx_square = 0.0;
  real pulse_worst = 0.0;
  real pulse_worst_share = 0.0;
  int pulse_servo = 0;
  tts_time_t servo_queue[$];

  // Count the cycles, advance the time of day and drive the core-side inputs
  always @(posedge clk) begin
    longint slot;
    longint value;
    longint span;
    cycle++;
    slot = cycle % HISTORY;
    rise_fs[slot] = $time;

    // Advance T by the addend of the last cycle, and apply a requested step
    if (cycle > 1) begin
      span = second_ns <<< 32;
      value = (tod.ns <<< 32) + tod.frac + addend_history[(cycle-1)%HISTORY] + step_request;
      step_request = 0;
      if (step_rate > 0.0 && rng.uniform() < step_rate) begin
        step_request = rng.range(-(second_ns / 2), second_ns / 2) <<< 32;
      end
      while (value >= span) begin
        value -= span;
        tod.sec++;
      end
      while (value < 0) begin
        value += span;
        tod.sec--;
      end
      tod.ns   = value >>> 32;
      tod.frac = value & 64'hFFFF_FFFF;
    end
    tod_history[slot] = tod;
    addend_history[slot] = addend_alternate != 0 && cycle % 2 == 0 ? addend_alternate : addend;
    time_now   <= '{sec: SEC_W'(tod.sec), ns: NS_W'(tod.ns), frac: STAMP_FRAC_W'(tod.frac >>> 16)};
    addend_now <= (ADDEND_W + 1)'(addend_history[slot]);
    second     <= NS_W'(second_ns);

    // Core reset
    if (reset_request != 0) begin
      rst_n <= 1'b0;
      in_reset = 1'b1;
      reset_left = reset_request;
      reset_request = 0;
      assert_cycle = cycle;
      for (int i = 0; i < 3; i++) begin
        expected[i].delete();
        expected_seq[i] = 0;
      end
      servo_queue.delete();
      enable = 3'b000;
      tx_delay = 0;
      rx_delay = 0;
      pulse_delay = 0;
      pulse_corr = 0;
      deliveries = 0;
      // Hold the setup phase of the release write through the reset
      if (enable_at_release != 3'b000) begin
        reg_setup <= '{
            write: 1'b1,
            read: 1'b0,
            addr: TS_CTRL,
            wdata: 32'h100 | 32'(enable_at_release)
        };
      end
    end else if (in_reset && reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
        release_cycle = cycle;
        if (enable_at_release != 3'b000) begin
          reg_req <= '{
              write: 1'b1,
              read: 1'b0,
              addr: TS_CTRL,
              wdata: 32'h100 | 32'(enable_at_release)
          };
          reg_setup <= '0;
          enable = enable_at_release;
          release_write = 1'b1;
        end
      end
    end

    if (release_write && rst_n) begin
      reg_req <= '0;
      release_write = 1'b0;
    end

    // Transmit marks, one-cycle strobes in this cycle
    if (tx_burst > 0 || (tx_rate > 0.0 && rng.uniform() < tx_rate)) begin
      mark_t mark;
      if (tx_burst > 0) tx_burst--;
      tx_mark <= 1'b1;
      if (!in_reset && reset_request == 0 && enable[TS_TX]) begin
        mark = '{
            mark_fs: $time,
            cycle: cycle,
            rise_first: 1'b0,
            fine_expected: 1'b1,
            coarse_expected: 1'b0,
            delay: tx_delay
        };
        expected[TS_TX].push_back(mark);
      end
    end else begin
      tx_mark <= 1'b0;
    end

    // Deliver DDMTD results
    dmtd_valid <= 1'b0;
    if (delivery_queue.size() > 0 && delivery_queue[0].at_fs <= $time) begin
      if (!dmtd_hold) begin
        dmtd_valid  <= 1'b1;
        dmtd_result <= delivery_queue[0].result;
        delivery_cycle = cycle;
        deliveries++;
        delivered.push_back('{at_fs: cycle, result: delivery_queue[0].result});
        if (delivered.size() > 8) void'(delivered.pop_front());
        last_slope = longint'(delivery_queue[0].result.ref_period)
            - longint'(delivery_queue[0].result.local_period);
        if (debug) begin
          $display("  result at cycle %0d phase %0.4f delta %0d periods %0d %0d", cycle,
                   real'($signed(delivery_queue[0].result.phase)) / 65536.0,
                   $signed(delivery_queue[0].result.delta), delivery_queue[0].result.ref_period,
                   delivery_queue[0].result.local_period);
        end
      end
      void'(delivery_queue.pop_front());
    end
  end

  always @(negedge clk) begin
    int results;
    fall_fs[cycle%HISTORY] = $time;

    // Count the results since the DDMTD was last disabled or lost, as the rule for the fine flag
    // reads it in the next cycle
    results = results_history[cycle%HISTORY];
    if (!rst_n || !dmtd_enabled || dmtd_lost) results = 0;
    else if (dmtd_valid && results < 2) results++;
    results_history[(cycle+1)%HISTORY] = results;
    if (debug && dut.u_fifo.i_push != 0) begin
      $display("  push cycle %0d sources %b start %0d", cycle, dut.u_fifo.i_push, cycle - 3);
    end
    if (debug && dut.rx_valid) begin
      $display("  close cycle %0d position %0.4f late %0d fine %0d age %0d", cycle,
               real'(dut.rx_position) / 65536.0, dut.rx_late, dut.rx_fine, dut.u_phase.count_r);
    end

    // Take pulse stamps for the servo
    if (pulse_valid && rst_n) begin
      servo_queue.push_back(pulse_stamp);
      pulse_servo++;
      if (!irq_pulse_in) fail("a pulse stamp for the servo came without PULSE_IN");
    end
  end

  // Find the local cycle that holds an instant
  function automatic longint cycle_at(longint at_fs);
    longint c;
    c = cycle;
    while (c > 1 && rise_fs[c%HISTORY] > at_fs) c--;
    return c;
  endfunction

  // Local time of an instant: T(c) plus the elapsed part of cycle c times A(c)
  function automatic tod_t local_time(longint at_fs);
    longint c;
    real part;
    real extra;
    tod_t result;
    c = cycle_at(at_fs);
    part = real'(at_fs - rise_fs[c%HISTORY]) / real'(rise_fs[(c+1)%HISTORY] - rise_fs[c%HISTORY]);
    extra = part * real'(addend_history[c%HISTORY]);
    result = tod_history[c%HISTORY];
    result.frac += longint'($floor(extra));
    return result;
  endfunction

  // Reference domain: accept marks as the specification says, and drive new ones
  int ref_reset_request = 0;
  int ref_reset_left = 0;
  int ref_since = 0;
  int ref_gap = 3;
  real rx_rate = 0.0;
  int rx_gap_min = 4;
  int rx_gap_max = 200;
  int rx_wait = 50;
  int rx_ignored = 0;
  bit ref_premark = 1'b0;
  bit ref_premark_done = 1'b0;
  int ref_after = -1;
  longint rx_force_cycle = 0;
  longint rx_results_needed = 3;

  always @(posedge clk_ref) begin
    bit accept;
    accept = 1'b0;
    if (!ref_rst_n) begin
      ref_since = 0;
      ref_gap   = 3;
    end else begin
      accept = rx_mark && ref_since >= 10 && ref_gap >= 3;
      if (rx_mark && !accept) rx_ignored++;
      if (accept) ref_gap = 0;
      else if (ref_gap < 3) ref_gap++;
      if (ref_since < 10) ref_since++;
    end

    // An accepted mark is stamped unless the core is in reset or still blanked
    if (accept) begin
      longint c;
      mark_t  mark;
      c = cycle_at($time);
      if (!in_reset && c >= release_cycle + 4 && enable[TS_RX]) begin
        mark = '{
            mark_fs: $time,
            cycle: c,
            rise_first: 1'b0,
            fine_expected: fine_expected(),
            coarse_expected: coarse_expected(),
            delay: rx_delay
        };
        expected[TS_RX].push_back(mark);
      end
    end

    // Reference reset, with a mark in the cycle before it, and marks in the last ignored cycle and
    // the first accepted one after it
    rx_mark <= 1'b0;
    if (ref_reset_request != 0 && !ref_premark) begin
      rx_mark <= 1'b1;
      ref_premark = 1'b1;
    end else if (ref_reset_request != 0) begin
      ref_rst_n <= 1'b0;
      ref_reset_left = ref_reset_request;
      ref_reset_request = 0;
      ref_premark = 1'b0;
      ref_premark_done = 1'b1;
    end else if (ref_reset_left > 0) begin
      ref_reset_left--;
      if (ref_reset_left == 0) begin
        ref_rst_n <= 1'b1;
        if (ref_premark_done) ref_after = 0;
        ref_premark_done = 1'b0;
      end
    end else if (ref_after >= 0) begin
      ref_after++;
      if (ref_after == 9 || ref_after == 10) rx_mark <= 1'b1;
      if (ref_after == 10) ref_after = -1;
    end else if (rx_force_cycle != 0 && cycle_at($time) == rx_force_cycle - 1) begin
      rx_mark <= 1'b1;
      rx_force_cycle = 0;
    end else if (rx_rate > 0.0) begin
      if (rx_wait > 0) begin
        rx_wait--;
      end else begin
        rx_mark <= 1'b1;
        rx_wait = int'(rng.range(rx_gap_min, rx_gap_max)) - 1;
      end
    end
  end

  // A receive stamp must be fine once results flow steadily and the slope is modest
  function automatic bit fine_expected();
    longint beat;
    beat = 64'd1 << dmtd_shift;
    return dmtd_enabled && !dmtd_lost && !dmtd_hold && deliveries >= rx_results_needed
        && cycle - delivery_cycle < 2 * beat - 16
        && (last_slope < 0 ? -last_slope : last_slope) * 16 < beat - 64;
  endfunction

  // A receive stamp must be coarse while the DDMTD is off or lost, before its first result, with a
  // stale result or a steep slope, each with a few cycles of margin
  longint dmtd_change_cycle = 0;
  logic   dmtd_state_seen = 1'b0;

  always @(posedge clk) begin
    if ((dmtd_enabled && !dmtd_lost) != dmtd_state_seen) begin
      dmtd_state_seen   = dmtd_enabled && !dmtd_lost;
      dmtd_change_cycle = cycle;
    end
  end

  function automatic bit coarse_expected();
    longint beat;
    beat = 64'd1 << dmtd_shift;
    if (cycle - dmtd_change_cycle < 8) return 1'b0;
    return !dmtd_enabled || dmtd_lost || deliveries == 0
        || cycle - delivery_cycle > 2 * beat + 4
        || (last_slope < 0 ? -last_slope : last_slope) * 16 > beat + 64;
  endfunction

  // DDMTD model, written from the specification: samplers, deglitchers, tags, phase, periods
  typedef struct {
    bit     level;
    int     run;
    longint run_tag;
    bit     seen;
    longint tag;
    bit     has_period;
    longint period;
    longint last_edge;
  } beat_t;

  beat_t local_beat;
  beat_t ref_beat;
  longint helper_count = 0;
  bit dmtd_first = 1'b1;
  longint dmtd_prev_phase = 0;
  int dmtd_seq = 0;
  bit model_lost = 1'b1;

  function automatic void beat_clear(inout beat_t beat);
    beat.seen = 1'b0;
    beat.has_period = 1'b0;
    beat.period = 0;
    beat.last_edge = helper_count;
  endfunction

  // Declare a level after glitch equal samples and tag a rising edge with its first sample
  function automatic bit beat_step(inout beat_t beat, input bit sample);
    bit rising;
    rising = 1'b0;
    if (sample == beat.level) begin
      beat.run = 0;
    end else begin
      if (beat.run == 0) beat.run_tag = helper_count;
      beat.run++;
      if (beat.run == glitch) begin
        beat.level = sample;
        beat.run   = 0;
        if (sample) begin
          rising = 1'b1;
          if (beat.seen) begin
            beat.period = beat.run_tag - beat.tag;
            beat.has_period = 1'b1;
          end
          beat.tag = beat.run_tag;
          beat.seen = 1'b1;
          beat.last_edge = helper_count;
        end
      end
    end
    return rising;
  endfunction

  function automatic longint wrap(longint value, longint beat);
    return ((value + beat / 2) % beat + beat) % beat - beat / 2;
  endfunction

  function automatic longint saturate_period(longint value);
    return value > 262143 ? 262143 : value;
  endfunction

  always @(posedge clk_dmtd) begin
    bit local_sample;
    bit ref_sample;
    bit ref_rise;
    longint beat;
    beat = 64'd1 << dmtd_shift;
    local_sample = clk;
    ref_sample = clk_ref;
    if (!dmtd_enabled) begin
      helper_count = 0;
      beat_clear(local_beat);
      beat_clear(ref_beat);
      dmtd_first = 1'b1;
      model_lost = 1'b1;
    end else begin
      helper_count++;
      void'(beat_step(local_beat, local_sample));
      ref_rise = beat_step(ref_beat, ref_sample);

      // Lose the run after 2N helper cycles without an edge on either beat
      if (helper_count - local_beat.last_edge > 2 * beat
          || helper_count - ref_beat.last_edge > 2 * beat) begin
        if (!model_lost) begin
          beat_clear(local_beat);
          beat_clear(ref_beat);
          dmtd_first = 1'b1;
        end
        model_lost = 1'b1;
      end else if (local_beat.seen && ref_beat.seen) begin
        model_lost = 1'b0;
      end

      // Send a result for a reference edge with a local edge in the run
      if (ref_rise && local_beat.seen && !model_lost) begin
        longint phase;
        longint delta;
        delivery_t item;
        phase = wrap(ref_beat.tag - local_beat.tag, beat);
        delta = dmtd_first ? 0 : wrap(phase - dmtd_prev_phase, beat);
        dmtd_prev_phase = phase;
        dmtd_first = 1'b0;
        item.result = '0;
        item.result.seq = DMTD_SEQ_W'(dmtd_seq);
        item.result.phase = PHASE_W'(phase <<< (16 - dmtd_shift));
        item.result.delta = DELTA_W'(delta <<< (16 - dmtd_shift));
        item.result.ref_period =
            PERIOD_W'(ref_beat.has_period ? saturate_period(ref_beat.period) : 0);
        item.result.local_period =
            PERIOD_W'(local_beat.has_period ? saturate_period(local_beat.period) : 0);
        item.at_fs = $time + longint'(3.0 * helper_period_fs) + 2 * PERIOD_FS;
        delivery_queue.push_back(item);
        dmtd_seq++;
      end
    end
  end

  always @(posedge clk) begin
    dmtd_lost <= model_lost || !dmtd_enabled;
  end

  // Pulses
  real pulse_rate = 0.0;
  bit  pulse_busy = 1'b0;

  // Raise the pulse input at an instant and decide which sampling edge sees it first
  task automatic pulse_at(longint at_fs, longint high_fs);
    longint c;
    bit rise_first;
    mark_t mark;
    wait_until(real'(at_fs));
    pps_in = 1'b1;
    c = cycle;
    rise_first = !clk;
    if (rise_first) c++;
    if (!in_reset && assert_cycle < c && c >= release_cycle + 4) begin
      if (enable[TS_PULSE]) begin
        mark = '{
            mark_fs: at_fs,
            cycle: c,
            rise_first: rise_first,
            fine_expected: 1'b1,
            coarse_expected: 1'b0,
            delay: pulse_delay + pulse_corr
        };
        expected[TS_PULSE].push_back(mark);
      end
      pulse_corr = 0;
    end
    wait_until(real'($time + high_fs));
    pps_in = 1'b0;
  endtask

  // Register port, one access at a time
  bit bus_busy = 1'b0;

  task automatic bus_lock();
    while (bus_busy) @(posedge clk);
    bus_busy = 1'b1;
  endtask

  // Leave the port idle after the last access
  task automatic bus_unlock();
    @(posedge clk);
    reg_setup <= '0;
    reg_req <= '0;
    bus_busy = 1'b0;
  endtask

  // Present one access for one cycle and take the answer in the middle of the cycle. Accesses
  // inside one lock follow each other without idle cycles. The setup phase is driven from the call
  // to the access cycle, so that it can overlap the access before, which the unit allows.
  task automatic reg_access(bit write, logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit refused);
    reg_setup <= '{write: write, read: !write, addr: addr, wdata: wdata};
    @(posedge clk);
    reg_setup <= '0;
    reg_req   <= '{write: write, read: !write, addr: addr, wdata: wdata};
    @(negedge clk);
    rdata   = reg_rsp.rdata;
    refused = reg_rsp.refused;
  endtask

  task automatic reg_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b1, addr, wdata, rdata, refused);
    if (refused) fail($sformatf("write of 0x%08x to 0x%03x refused", wdata, addr));
  endtask

  task automatic reg_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] rdata);
    bit refused;
    reg_access(1'b0, addr, 0, rdata, refused);
    if (refused) fail($sformatf("read of 0x%03x refused", addr));
  endtask

  // Read one entry from the FIFO
  task automatic pop_entry(output bit valid, output entry_t entry);
    logic [31:0] word;
    logic [31:0] ns_word;
    logic [31:0] low;
    logic [31:0] high;
    reg_read(TS_POP, word);
    valid = word[31];
    entry = '{
        source: int'(word[29:28]),
        fine: word[30],
        seq: int'(word[23:16]),
        sec: 0,
        ns: 0,
        frac: longint'(word[15:0])
    };
    reg_read(TS_NS, ns_word);
    reg_read(TS_SEC_LO, low);
    reg_read(TS_SEC_HI, high);
    if (!valid) begin
      if (word != 0 || ns_word != 0 || low != 0 || high != 0) fail("an empty pop returned data");
      return;
    end
    entry.ns  = longint'(ns_word[NS_W-1:0]);
    entry.sec = (longint'(high[15:0]) <<< 32) | longint'(low);
  endtask

  // Work out a receive stamp as the specification's arithmetic gives it. The rising-edge output
  // changes in cycle x = c + 2 and the falling-edge output in c + 2 or c + 3, as the bench clocks
  // have no metastability.
  function automatic tod_t rx_arithmetic(mark_t mark, output bit fine);
    longint x;
    longint fall_cycle;
    longint beat;
    longint n;
    longint depth;
    longint age;
    longint slope;
    longint extrapolation;
    longint position;
    longint stamp_cycle;
    longint sub_cycle;
    int found;
    tts_dmtd_result_t result;
    beat = 64'd1 << dmtd_shift;
    x = mark.cycle + 2;
    fall_cycle = mark.mark_fs < fall_fs[mark.cycle%HISTORY] ? mark.cycle + 2 : mark.cycle + 3;
    found = -1;
    for (int i = delivered.size() - 1; i >= 0; i--) begin
      if (delivered[i].at_fs <= x - 5) begin
        found = i;
        break;
      end
    end
    fine = results_history[(x-4)%HISTORY] == 2 && found >= 0;
    position = 0;
    if (fine) begin
      result = delivered[found].result;
      n = x - delivered[found].at_fs;
      depth = longint'(result.phase[15:0]) >> (16 - dmtd_shift);
      if (longint'(result.local_period) > beat && depth + beat < longint'(result.local_period)) begin
        depth += beat / 2;
      end
      age = n + 6 + depth;
      slope = longint'(result.ref_period) - longint'(result.local_period);
      extrapolation = (slope * age) >>> (2 * dmtd_shift - 16);
      position = (longint'(result.phase[15:0]) + extrapolation) & 64'hFFFF;
      fine = n < 2 * beat && (slope < 0 ? -slope : slope) <= beat / 16
          && extrapolation <= 8192 && extrapolation >= -8192;
    end
    if (!fine) begin
      stamp_cycle = x - 2;
      position = 0;
    end else if (position >= 16384 && position < 49152) begin
      stamp_cycle = x - 2;
    end else if (position < 16384) begin
      stamp_cycle = fall_cycle - 2;
    end else begin
      stamp_cycle = fall_cycle - 3;
    end
    sub_cycle = (position * addend_history[stamp_cycle%HISTORY]) >>> 32;
    return add_offset(tod_history[stamp_cycle%HISTORY], sub_cycle + mark.delay, second_ns);
  endfunction

  // Score an entry against the oldest stamp expected from its source
  task automatic score(entry_t entry);
    mark_t mark;
    tod_t stamp;
    tod_t want;
    tod_t truth;
    real error;
    real position;
    bit want_fine;
    stamp = '{sec: entry.sec, ns: entry.ns, frac: entry.frac <<< 16};
    if (entry.source > 2) begin
      fail($sformatf("entry with source %0d", entry.source));
      return;
    end
    popped[entry.source]++;
    if (expected[entry.source].size() == 0) begin
      fail($sformatf("unexpected entry of source %0d, seq %0d", entry.source, entry.seq));
      return;
    end
    mark = expected[entry.source].pop_front();
    if (entry.seq != expected_seq[entry.source] % 256) begin
      fail($sformatf(
           "source %0d seq %0d, expected %0d",
           entry.source,
           entry.seq,
           expected_seq[entry.source] % 256
           ));
    end
    expected_seq[entry.source]++;
    case (entry.source)
      TS_TX: begin
        want = add_offset(tod_history[mark.cycle%HISTORY], mark.delay, second_ns);
        if (want != stamp || !entry.fine) begin
          fail($sformatf(
               "transmit stamp %0d.%09d+%0d in cycle %0d, expected %0d.%09d+%0d",
               stamp.sec,
               stamp.ns,
               entry.frac,
               mark.cycle,
               want.sec,
               want.ns,
               want.frac >>> 16
               ));
        end
      end
      TS_RX: begin
        want = rx_arithmetic(mark, want_fine);
        if (want != stamp || want_fine != entry.fine) begin
          fail($sformatf(
               "receive stamp %0d.%09d+%0d fine %0d in cycle %0d, the arithmetic gives %0d.%09d+%0d fine %0d",
               stamp.sec,
               stamp.ns,
               entry.frac,
               entry.fine,
               mark.cycle,
               want.sec,
               want.ns,
               want.frac >>> 16,
               want_fine
               ));
        end
        truth = local_time(mark.mark_fs);
        error = difference_ns(stamp, truth, second_ns) - real'(mark.delay) / 65536.0;
        if (debug) begin
          $display("  rx c %0d phase %0.4f fine %0d error %0.4f age %0d slope %0d", mark.cycle,
                   real'(mark.mark_fs - rise_fs[mark.cycle%HISTORY]) / local_period_fs, entry.fine,
                   error, mark.cycle - delivery_cycle, last_slope);
        end
        position = real'(mark.mark_fs - rise_fs[mark.cycle%HISTORY])
            / real'(rise_fs[(mark.cycle+1)%HISTORY] - rise_fs[mark.cycle%HISTORY]);
        if (mark.fine_expected) rx_fine_expected++;
        if (entry.fine && (position < 1.0 / 16.0 || position > 15.0 / 16.0)) rx_near_rise++;
        if (entry.fine && position > 7.0 / 16.0 && position < 9.0 / 16.0) rx_near_fall++;
        if (entry.fine) begin
          rx_fine++;
          rx_square += error * error;
          if ((error < 0 ? -error : error) > rx_worst) rx_worst = error < 0 ? -error : error;
          if (error > 1.0 || error < -1.0) begin
            fail($sformatf(
                 "fine receive stamp %0.3f ns from the true time in cycle %0d", error, mark.cycle));
          end
        end else begin
          rx_coarse++;
          want = add_offset(tod_history[mark.cycle%HISTORY], mark.delay, second_ns);
          if (want != stamp) begin
            fail($sformatf(
                 "coarse receive stamp %0.3f ns from the true time in cycle %0d", error, mark.cycle
                 ));
          end
          if (mark.fine_expected) begin
            fail($sformatf("receive stamp in cycle %0d is coarse", mark.cycle));
          end
        end
        if (entry.fine && mark.coarse_expected) begin
          fail($sformatf("receive stamp in cycle %0d is fine", mark.cycle));
        end
      end
      default: begin
        longint quarter;
        quarter = addend_history[mark.cycle%HISTORY] >>> 18;
        want = add_offset(
            tod_history[mark.cycle%HISTORY],
            (mark.rise_first ? -quarter : quarter) + mark.delay,
            second_ns
        );
        truth = local_time(mark.mark_fs);
        error = difference_ns(stamp, truth, second_ns) - real'(mark.delay) / 65536.0;
        if ((error < 0 ? -error : error) > pulse_worst) pulse_worst = error < 0 ? -error : error;
        if ((error < 0 ? -error : error) / (real'(addend_history[mark.cycle%HISTORY]) / 4294967296.0 / 4.0)
            > pulse_worst_share) begin
          pulse_worst_share = (error < 0 ? -error : error)
              / (real'(addend_history[mark.cycle%HISTORY]) / 4294967296.0 / 4.0);
        end
        if (want != stamp || !entry.fine) begin
          fail($sformatf(
               "pulse stamp %0d.%09d+%0d in cycle %0d, expected %0d.%09d+%0d",
               stamp.sec,
               stamp.ns,
               entry.frac,
               mark.cycle,
               want.sec,
               want.ns,
               want.frac >>> 16
               ));
        end
        if ((error < 0 ? -error : error) >
            real'(addend_history[mark.cycle%HISTORY]) / 4294967296.0 / 4.0 + 2.0 / 65536.0) begin
          fail($sformatf("pulse stamp %0.4f ns from the true time", error));
        end
        if (servo_queue.size() == 0) begin
          fail("a pulse stamp did not reach the servo");
        end else if (servo_queue.pop_front() !=
            '{sec: SEC_W'(stamp.sec), ns: NS_W'(stamp.ns), frac: STAMP_FRAC_W'(entry.frac)}
            ) begin
          fail("the servo saw another pulse stamp than the FIFO");
        end
      end
    endcase
  endtask

  // Read the FIFO while traffic runs
  bit popper_on = 1'b0;

  initial begin : popper
    bit valid;
    entry_t entry;
    forever begin
      @(posedge clk);
      if (popper_on && !in_reset && reset_request == 0) begin
        bus_lock();
        pop_entry(valid, entry);
        bus_unlock();
        if (valid) score(entry);
      end
    end
  end

  // Stop a hung test
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 64'd20_000_000_000_000;
    #(limit);
    $display("FAIL tts_stamp.%s: no end after %0d fs", test_name, limit);
    $finish;
  end

  `include "stamp_tests.svh"

  initial begin
    longint seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tx";
    debug = $test$plusargs("debug");
    if (!$value$plusargs("seed=%d", seed)) seed = 20261220;
    rng = new(seed);
    edge_rng = new(seed ^ 64'h5EED);
    for (int i = 0; i < 3; i++) begin
      expected_seq[i] = 0;
      popped[i] = 0;
    end
    tod = '{sec: START_SEC, ns: 0, frac: 0};
    run_test(test_name);
    if (errors == 0) $display("PASS tts_stamp.%s", test_name);
    else $display("FAIL tts_stamp.%s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
