// Timestamp unit tests, included in stamp_tb

// Wait for the next rising edge and for the bench's own edge processes, so that the cycle count
// is that of the new cycle
task automatic next_cycle();
  @(posedge clk);
  #1;
endtask

// Start the clocks, release both resets and enable the sources
task automatic start_unit(logic [2:0] sources);
  clocks_on = 1'b1;
  reset_left = 4;
  ref_reset_left = 3;
  wait (!in_reset);
  repeat (8) @(posedge clk);
  bus_lock();
  reg_write(TS_CTRL, 32'h100 | 32'(sources));
  bus_unlock();
  enable = sources;
endtask

// Start the DDMTD at N = 2^dmtd_shift
task automatic start_dmtd();
  @(posedge clk);
  dmtd_k <= 5'(dmtd_shift);
  dmtd_enabled <= 1'b1;
  deliveries = 0;
endtask

// Write a delay register while no stamp is in flight
task automatic set_delay(logic [REG_ADDR_W-1:0] addr, longint value);
  bus_lock();
  reg_write(addr, 32'(value));
  bus_unlock();
  case (addr)
    TX_DELAY: tx_delay = value;
    RX_DELAY: rx_delay = value;
    PULSE_DELAY: pulse_delay = value;
    default: pulse_corr = value;
  endcase
endtask

// Run for a number of cycles, reporting progress
task automatic run_cycles(longint count);
  longint stop;
  longint next_report;
  stop = cycle + count;
  next_report = cycle + 20000;
  while (cycle < stop) begin
    @(posedge clk);
    if (cycle >= next_report) begin
      $display("  tts_stamp.%s: cycle %0d, %0d/%0d/%0d stamps read, %0d errors", test_name, cycle,
               popped[TS_TX], popped[TS_RX], popped[TS_PULSE], errors);
      next_report += 20000;
    end
  end
endtask

// Wait until every expected stamp has been read, then check that nothing else comes and that
// nothing was dropped
task automatic drain();
  bit valid;
  entry_t entry;
  logic [31:0] status;
  int idle;
  int waited;
  idle = 0;
  waited = 0;
  popper_on = 1'b1;
  while (idle < 200 && waited < 5000) begin
    @(posedge clk);
    idle = expected[0].size() + expected[1].size() + expected[2].size() == 0 ? idle + 1 : 0;
    waited++;
  end
  popper_on = 1'b0;
  bus_lock();
  pop_entry(valid, entry);
  reg_read(TS_STATUS, status);
  bus_unlock();
  if (valid) begin
    fail($sformatf("an entry of source %0d is left over", entry.source));
  end
  if (status[8]) fail("the FIFO overflowed, so the check above is not complete");
  for (int i = 0; i < 3; i++) begin
    if (expected[i].size() != 0) begin
      fail($sformatf("%0d stamps of source %0d were not made", expected[i].size(), i));
    end
  end
endtask

// Transmit stamps are T(c) plus the delay, bit for bit, across carries, borrows and steps
task automatic test_tx();
  second_ns = 1000;
  start_unit(3'b001);
  popper_on = 1'b1;
  step_rate = 0.002;
  for (int segment = 0; segment < 24; segment++) begin
    tx_rate = 0.0;
    repeat (12) @(posedge clk);
    set_delay(TX_DELAY, rng.range(-((second_ns - 16) <<< 16), (second_ns - 16) <<< 16));
    addend  = NOMINAL_ADDEND + rng.range(-(64'd1 <<< 24), 64'd1 <<< 24);
    tx_rate = 0.01 + 0.06 * rng.uniform();
    if (segment % 4 == 1) tx_burst = 12;
    run_cycles(2000);
  end
  tx_rate = 0.0;
  repeat (12) @(posedge clk);
  drain();
  $display("  tts_stamp.tx: %0d transmit stamps checked bit for bit", popped[TS_TX]);
  if (popped[TS_TX] < 1000) fail($sformatf("only %0d transmit stamps", popped[TS_TX]));
endtask

// Pulse stamps are centred in their half cycle, bit for bit, with the delay and the one-shot
// correction, over random arrival phases and arrivals within 2 ps of each sampling edge
task automatic test_pulse();
  longint period;
  longint at;
  start_unit(3'b100);
  popper_on = 1'b1;
  step_rate = 0.001;
  period = PERIOD_FS;
  for (int pulse = 0; pulse < 400; pulse++) begin
    repeat (int'(rng.range(6, 30))) @(posedge clk);
    if (pulse % 25 == 0) begin
      set_delay(PULSE_DELAY, rng.range(-(64'd500 <<< 16), 64'd500 <<< 16));
      addend = NOMINAL_ADDEND + rng.range(-(64'd1 <<< 28), 64'd1 <<< 28);
      repeat (6) @(posedge clk);
    end
    if (rng.uniform() < 0.3) begin
      set_delay(PULSE_CORR, rng.range(-(64'd200 <<< 16), 64'd200 <<< 16));
    end
    repeat (3) @(posedge clk);
    at = rise_fs[cycle%HISTORY] + 2 * period;
    if (pulse % 3 == 0) begin
      at += rng.range(0, 1) * period / 2 + rng.range(-2000, 2000);
    end else begin
      at += rng.range(0, period - 1);
    end
    pulse_at(at, rng.range(period * 6 / 10, period * 20));
  end
  repeat (12) @(posedge clk);
  drain();
  $display(
      "  tts_stamp.pulse: %0d pulse stamps, worst error %0.4f ns, at most %0.5f of a quarter addend",
      popped[TS_PULSE], pulse_worst, pulse_worst_share);
  if (popped[TS_PULSE] < 350) fail($sformatf("only %0d pulse stamps", popped[TS_PULSE]));
  if (pulse_servo != popped[TS_PULSE]) begin
    fail($sformatf("%0d stamps went to the servo for %0d pulses", pulse_servo, popped[TS_PULSE]));
  end
endtask

// Receive stamps against true time, for one clock scenario
task automatic rx_scenario(int shift, real ppm, real position, real jitter, int glitch_count,
                           longint count);
  real rms;
  dmtd_shift = shift;
  local_ppm = ppm;
  start_position = position;
  jitter_fs = jitter;
  glitch = glitch_count;
  start_unit(3'b010);
  set_delay(RX_DELAY, rng.range(-(64'd200 <<< 16), 64'd200 <<< 16));
  start_dmtd();
  popper_on = 1'b1;
  rx_gap_min = 20;
  rx_gap_max = 300;
  rx_rate = 1.0;
  run_cycles(count);
  rx_rate = 0.0;
  repeat (20) @(posedge clk);
  drain();
  rms = rx_fine == 0 ? 0.0 : $sqrt(rx_square / real'(rx_fine));
  $display(
      "  tts_stamp.%s: N = 2^%0d, %0.1f ppm, %0d fine and %0d coarse receive stamps, worst %0.3f ns, RMS %0.3f ns",
      test_name, shift, ppm, rx_fine, rx_coarse, rx_worst, rms);
  $display(
      "  tts_stamp.%s: %0d fine stamps within 1/16 cycle of the rising sampling edge, %0d of the falling one",
      test_name, rx_near_rise, rx_near_fall);
  if (rx_fine_expected < 100) begin
    fail($sformatf("only %0d receive stamps were due to be fine", rx_fine_expected));
  end
endtask

// Alternate the addend between cycles and step the time of day, so that a stamp dated one cycle
// off or scaled by the wrong addend is several ns wrong
task automatic test_rx_addend();
  addend_alternate = 64'd11 <<< 32;
  step_rate = 0.01;
  rx_scenario(10, 20.0, 0.1, 0.0, 4, 60000);
endtask

// Coarse stamps while the DDMTD is off, before its first result, with stale results and while lost
task automatic test_rx_rules();
  longint beat;
  dmtd_shift = 10;
  local_ppm = 3.0;
  start_position = 0.6;
  beat = 64'd1 << dmtd_shift;
  start_unit(3'b010);
  popper_on = 1'b1;
  rx_gap_min = 20;
  rx_gap_max = 120;
  rx_rate = 1.0;
  $display("  tts_stamp.rx_rules: DDMTD off");
  run_cycles(3000);
  rx_results_needed = 3;
  start_dmtd();
  $display("  tts_stamp.rx_rules: DDMTD on");
  run_cycles(8 * beat);
  $display("  tts_stamp.rx_rules: results held back");
  dmtd_hold = 1'b1;
  run_cycles(4 * beat);
  dmtd_hold  = 1'b0;
  deliveries = 0;
  run_cycles(6 * beat);
  $display("  tts_stamp.rx_rules: lost");
  force dmtd_lost = 1'b1;
  run_cycles(2 * beat);
  release dmtd_lost;
  deliveries = 0;
  run_cycles(6 * beat);
  $display("  tts_stamp.rx_rules: DDMTD off again, and marks closer than 4 cycles");
  @(posedge clk);
  dmtd_enabled <= 1'b0;
  rx_gap_min = 1;
  rx_gap_max = 24;
  run_cycles(6000);
  rx_rate = 0.0;
  repeat (20) @(posedge clk);
  drain();
  $display("  tts_stamp.rx_rules: %0d fine and %0d coarse receive stamps, %0d marks ignored",
           rx_fine, rx_coarse, rx_ignored);
  if (rx_coarse < 50 || rx_fine < 50 || rx_ignored < 50) fail("a rule was not exercised");
endtask

// Coarse stamps, dated exactly, when the slope between results is steeper than N/16 per beat
task automatic test_rx_steep();
  dmtd_shift = 10;
  local_ppm = 100.0;
  start_position = 0.2;
  jitter_fs = 10000.0;
  start_unit(3'b010);
  set_delay(RX_DELAY, rng.range(-(64'd200 <<< 16), 64'd200 <<< 16));
  start_dmtd();
  popper_on = 1'b1;
  rx_gap_min = 20;
  rx_gap_max = 300;
  rx_rate = 1.0;
  run_cycles(40000);
  rx_rate = 0.0;
  repeat (20) @(posedge clk);
  drain();
  $display("  tts_stamp.rx_steep: %0d fine and %0d coarse receive stamps, slope %0d of N = %0d",
           rx_fine, rx_coarse, last_slope, 1 << dmtd_shift);
  if (rx_coarse < 100 || rx_fine != 0) fail("the slope rule was not exercised");
endtask

// Order across sources, drops, loss counts, the sticky flag, the interrupts and the numbering
typedef struct {
  longint start;
  int source;
  int seq;
} event_t;

event_t events[$];
int seq_count[3];
int ready_count = 0;
int overflow_count = 0;

always @(negedge clk) begin
  if (irq_ready) ready_count++;
  if (irq_overflow) overflow_count++;
end

// Note an event with the cycle in which its stamp starts, keeping the list sorted by that cycle
// and then by source
function automatic void note_event(longint start, int source);
  event_t item;
  int place;
  item = '{start: start, source: source, seq: seq_count[source]};
  seq_count[source]++;
  place = events.size();
  while (place > 0 && (events[place-1].start > start
                       || (events[place-1].start == start && events[place-1].source > source))) begin
    place--;
  end
  events.insert(place, item);
endfunction

// Make marks of the chosen sources whose stamps all start in cycle c + 2: a receive mark whose
// reference edge falls in cycle c - 1, a pulse seen first by the falling edge of cycle c and a
// transmit mark in cycle c + 2
task automatic fifo_round(logic [2:0] sources);
  longint c;
  next_cycle();
  c = cycle + 2;
  if (sources[TS_RX]) begin
    rx_force_cycle = c - 1;
    note_event(c + 2, TS_RX);
  end
  if (sources[TS_PULSE]) begin
    fork
      pulse_at(rise_fs[cycle%HISTORY] + 2 * PERIOD_FS + PERIOD_FS / 5, 3 * PERIOD_FS);
    join_none
    note_event(c + 2, TS_PULSE);
  end
  while (cycle < c + 1) next_cycle();
  if (sources[TS_TX]) begin
    tx_burst = 1;
    note_event(c + 2, TS_TX);
  end
  repeat (8) @(posedge clk);
endtask

// Pops the register port made, by the cycle of their first access cycle, and the entries the model
// hands to them (-1 for an empty pop)
longint pop_log[$];
int model_popped[$];

always @(negedge clk) begin
  if (rst_n && dut.pop) pop_log.push_back(cycle);
end

function automatic void fifo_model_pop(inout int level, inout int queue[$], inout int pop_next);
  int index;
  index = -1;
  if (level > 0) begin
    index = queue.pop_front();
    level--;
  end
  model_popped.push_back(index);
  pop_next++;
endfunction

// Predict the level, the losses and the interrupt counts of the FIFO from the sorted events. The
// model stages each source's stamp in one register and feeds the adder one stamp a cycle, the
// oldest first and the first source among stamps of one cycle. A stamp that finds its source's
// register still waiting is dropped in its own cycle, and the FIFO decides the others one cycle
// after the adder takes them.
task automatic fifo_predict(int threshold, int kept_before, output int kept, output int lost[3],
                            output int ready, output int overflow);
  int level;
  int held[3];
  int next;
  int chosen;
  int arrival[3];
  longint now;
  bit dropped_now;
  int served_before;
  int pop_next;
  int queue[$];
  level = kept_before;
  pop_next = 0;
  model_popped.delete();
  ready = 0;
  overflow = 0;
  served_before = -1;
  for (int i = 0; i < 3; i++) begin
    lost[i] = 0;
    held[i] = -1;
  end
  if (events.size() == 0) begin
    kept = level;
    return;
  end
  next = 0;
  now  = events[0].start;
  while (pop_next < pop_log.size() && pop_log[pop_next] < now + 2) begin
    fifo_model_pop(level, queue, pop_next);
  end
  while (next < events.size() || held[0] >= 0 || held[1] >= 0 || held[2] >= 0
         || served_before >= 0) begin
    dropped_now = 1'b0;

    // Decide the stamp the adder took in the cycle before
    if (served_before >= 0) begin
      if (level < TS_DEPTH) begin
        level++;
        queue.push_back(served_before);
        if (level >= threshold) ready++;
      end else begin
        lost[events[served_before].source]++;
        events[served_before].seq = -1 - events[served_before].seq;
        dropped_now = 1'b1;
      end
      served_before = -1;
    end

    // Take this cycle's arrivals and pick the oldest candidate
    for (int i = 0; i < 3; i++) arrival[i] = -1;
    while (next < events.size() && events[next].start == now) begin
      arrival[events[next].source] = next;
      next++;
    end
    chosen = -1;
    for (int i = 0; i < 3; i++) begin
      int candidate;
      candidate = held[i] >= 0 ? held[i] : arrival[i];
      if (candidate >= 0 && (chosen < 0 || events[candidate].start < events[chosen].start)) begin
        chosen = candidate;
      end
    end
    for (int i = 0; i < 3; i++) begin
      if (held[i] >= 0 && held[i] == chosen) begin
        held[i] = arrival[i];
      end else if (held[i] >= 0 && arrival[i] >= 0) begin
        lost[i]++;
        events[arrival[i]].seq = -1 - events[arrival[i]].seq;
        dropped_now = 1'b1;
      end else if (arrival[i] >= 0 && arrival[i] != chosen) begin
        held[i] = arrival[i];
      end
    end
    served_before = chosen;
    if (dropped_now) overflow++;

    // Pop after the write decision, which saw the level at the start of the cycle
    while (pop_next < pop_log.size() && pop_log[pop_next] == now + 2) begin
      fifo_model_pop(level, queue, pop_next);
    end
    now++;
  end
  while (pop_next < pop_log.size()) fifo_model_pop(level, queue, pop_next);
  kept = level;
endtask

// Pop every entry and compare source and number with the kept events, in order
task automatic fifo_pop_all(int count);
  bit valid;
  entry_t entry;
  int checked;
  checked = 0;
  for (int i = 0; i < events.size(); i++) begin
    if (events[i].seq < 0) continue;
    bus_lock();
    pop_entry(valid, entry);
    bus_unlock();
    if (!valid) begin
      fail($sformatf("the FIFO ran empty after %0d entries", checked));
      break;
    end
    if (entry.source != events[i].source || entry.seq != events[i].seq % 256) begin
      fail($sformatf(
           "entry %0d is source %0d seq %0d, expected source %0d seq %0d",
           checked,
           entry.source,
           entry.seq,
           events[i].source,
           events[i].seq
           ));
    end
    checked++;
  end
  if (checked != count) fail($sformatf("%0d entries popped, %0d expected", checked, count));
  bus_lock();
  pop_entry(valid, entry);
  bus_unlock();
  if (valid) fail("an entry is left after the kept ones");
  events.delete();
  pop_log.delete();
endtask

task automatic fifo_check_registers(int level, bit overflow, int lost[3]);
  logic [31:0] status;
  logic [31:0] lost_word;
  bus_lock();
  reg_read(TS_STATUS, status);
  reg_read(TS_LOST, lost_word);
  bus_unlock();
  if (status != (32'(level) | (32'(overflow) << 8))) begin
    fail($sformatf("TS_STATUS 0x%08x, expected level %0d and overflow %0d", status, level, overflow
         ));
  end
  if (lost_word != {8'h00, 8'(lost[2]), 8'(lost[1]), 8'(lost[0])}) begin
    fail($sformatf("TS_LOST 0x%08x, expected %0d, %0d, %0d", lost_word, lost[0], lost[1], lost[2]));
  end
endtask

task automatic test_fifo();
  int kept;
  int lost[3];
  int none[3];
  int ready;
  int overflow;
  int threshold;
  start_position = 0.3;
  start_unit(3'b111);
  pop_log.delete();
  threshold = 5;
  bus_lock();
  reg_write(TS_CTRL, 32'h0000_0507);
  bus_unlock();
  for (int i = 0; i < 3; i++) begin
    seq_count[i] = 0;
    none[i] = 0;
  end

  // Fill past the end with rounds of one to three sources, several sharing a cycle
  $display("  tts_stamp.fifo: filling the FIFO past its depth");
  for (int round = 0; round < 14; round++) begin
    fifo_round(round < 4 ? 3'b111 : 3'(rng.range(1, 7)));
  end
  repeat (20) @(posedge clk);
  fifo_predict(threshold, 0, kept, lost, ready, overflow);
  if (debug)
    foreach (events[i]) $display("  event start %0d source %0d", events[i].start, events[i].source);
  fifo_check_registers(kept, 1'b1, lost);
  if (ready != ready_count || overflow != overflow_count) begin
    fail($sformatf(
         "%0d TS_READY and %0d TS_OVERFLOW events, expected %0d and %0d",
         ready_count,
         overflow_count,
         ready,
         overflow
         ));
  end
  $display("  tts_stamp.fifo: %0d entries kept, %0d/%0d/%0d dropped", kept, lost[0], lost[1],
           lost[2]);
  if (kept != TS_DEPTH) fail("the FIFO did not fill");
  fifo_pop_all(kept);

  // Clear the flag and the loss counts, and check that numbering goes on across the drops
  $display("  tts_stamp.fifo: clearing the overflow, numbering after drops");
  bus_lock();
  reg_write(TS_STATUS, 32'h0000_00FF);
  bus_unlock();
  fifo_check_registers(0, 1'b1, lost);
  bus_lock();
  reg_write(TS_STATUS, 32'h0000_0100);
  bus_unlock();
  fifo_check_registers(0, 1'b0, none);
  ready_count = 0;
  overflow_count = 0;
  for (int round = 0; round < 4; round++) fifo_round(3'b111);
  repeat (20) @(posedge clk);
  fifo_predict(threshold, 0, kept, lost, ready, overflow);
  fifo_check_registers(kept, 1'b0, none);
  if (ready != ready_count || overflow_count != 0) fail("wrong interrupt events after the clear");
  fifo_pop_all(kept);

  // A disabled source makes no entry and keeps its number
  $display("  tts_stamp.fifo: disabled source");
  bus_lock();
  reg_write(TS_CTRL, 32'h0000_1006);
  bus_unlock();
  enable = 3'b110;
  repeat (3) begin
    tx_burst = 1;
    repeat (10) @(posedge clk);
  end
  bus_lock();
  reg_write(TS_CTRL, 32'h0000_1007);
  bus_unlock();
  enable = 3'b111;
  ready_count = 0;
  for (int round = 0; round < 6; round++) fifo_round(3'b111);
  repeat (20) @(posedge clk);
  fifo_predict(16, 0, kept, lost, ready, overflow);
  if (ready != ready_count)
    fail($sformatf("%0d TS_READY events at threshold 16, expected %0d", ready_count, ready));
  fifo_pop_all(kept);
  for (int i = 0; i < 3; i++) expected[i].delete();
endtask

// Stamps that wait for the adder, three sources in one cycle at the end of the FIFO, and pops in
// the cycles of the staggered writes
task automatic test_fifo_stage();
  int kept;
  int lost[3];
  int none[3];
  int ready;
  int overflow;
  longint c;
  int pops_in_full_write;
  start_position = 0.3;
  start_unit(3'b111);
  pop_log.delete();
  bus_lock();
  reg_write(TS_CTRL, 32'h0000_0F07);
  bus_unlock();
  for (int i = 0; i < 3; i++) begin
    seq_count[i] = 0;
    none[i] = 0;
  end

  // Back-to-back transmit marks behind three stamps of one cycle. The second transmit stamp waits
  // two cycles, and the third finds it still waiting.
  $display("  tts_stamp.fifo_stage: transmit bursts behind three stamps of one cycle");
  ready_count = 0;
  overflow_count = 0;
  for (int burst = 1; burst <= 3; burst++) begin
    next_cycle();
    c = cycle + 2;
    rx_force_cycle = c - 1;
    note_event(c + 2, TS_RX);
    fork
      pulse_at(rise_fs[cycle%HISTORY] + 2 * PERIOD_FS + PERIOD_FS / 5, 3 * PERIOD_FS);
    join_none
    note_event(c + 2, TS_PULSE);
    while (cycle < c + 1) next_cycle();
    tx_burst = burst;
    for (int i = 0; i < burst; i++) note_event(c + 2 + i, TS_TX);
    repeat (12) @(posedge clk);
  end
  repeat (20) @(posedge clk);
  fifo_predict(15, 0, kept, lost, ready, overflow);
  $display("  tts_stamp.fifo_stage: %0d entries kept, %0d/%0d/%0d dropped", kept, lost[0], lost[1],
           lost[2]);
  if (lost[TS_TX] != 1)
    fail($sformatf("%0d transmit stamps dropped behind a waiting one", lost[TS_TX]));
  fifo_check_registers(kept, lost[TS_TX] != 0, lost);
  if (ready != ready_count || overflow != overflow_count) begin
    fail($sformatf(
         "%0d TS_READY and %0d TS_OVERFLOW events, expected %0d and %0d",
         ready_count,
         overflow_count,
         ready,
         overflow
         ));
  end
  fifo_pop_all(kept);
  bus_lock();
  reg_write(TS_STATUS, 32'h0000_0100);
  bus_unlock();

  // Fill to 16 - room, then three stamps of one cycle, for each room of 0 to 3
  for (int room = 0; room <= 3; room++) begin
    $display("  tts_stamp.fifo_stage: three stamps of one cycle with room for %0d", room);
    ready_count = 0;
    overflow_count = 0;
    for (int i = 0; i < TS_DEPTH - room; i++) begin
      next_cycle();
      tx_burst = 1;
      note_event(cycle + 1, TS_TX);
      repeat (4) @(posedge clk);
    end
    fifo_round(3'b111);
    repeat (20) @(posedge clk);
    fifo_predict(15, 0, kept, lost, ready, overflow);
    fifo_check_registers(kept, room < 3, lost);
    if (ready != ready_count || overflow != overflow_count) begin
      fail($sformatf(
           "room %0d: %0d TS_READY and %0d TS_OVERFLOW events, expected %0d and %0d",
           room,
           ready_count,
           overflow_count,
           ready,
           overflow
           ));
    end
    fifo_pop_all(kept);
    bus_lock();
    reg_write(TS_STATUS, 32'h0000_0100);
    bus_unlock();
    fifo_check_registers(0, 1'b0, none);
  end

  // Pops every other cycle while three stamps of one cycle are written into a FIFO with one free
  // entry. A pop never makes room for a write of its own cycle.
  pops_in_full_write = 0;
  for (int offset = 0; offset < 2; offset++) begin
    int pops_in_write;
    logic [31:0] words[$];
    $display(
        "  tts_stamp.fifo_stage: pops every other cycle, offset %0d, into a FIFO with one free entry",
        offset);
    ready_count = 0;
    overflow_count = 0;
    pop_log.delete();
    for (int i = 0; i < TS_DEPTH - 1; i++) begin
      next_cycle();
      tx_burst = 1;
      note_event(cycle + 1, TS_TX);
      repeat (4) @(posedge clk);
    end
    pops_in_write = 0;
    fork
      begin
        logic [31:0] word;
        repeat (6 + offset) @(posedge clk);
        bus_lock();
        repeat (6) begin
          reg_read(TS_POP, word);
          words.push_back(word);
          if (dut.u_fifo.i_push) pops_in_write++;
          if (dut.u_fifo.i_push && dut.level == TS_LEVEL_W'(TS_DEPTH)) pops_in_full_write++;
          reg_read(TS_LOST, word);
        end
        bus_unlock();
      end
    join_none
    fifo_round(3'b111);
    repeat (30) @(posedge clk);
    fifo_predict(15, 0, kept, lost, ready, overflow);
    if (pops_in_write == 0) fail("no pop met a write");
    if (model_popped.size() != words.size()) begin
      fail($sformatf("%0d pops seen, %0d made", model_popped.size(), words.size()));
    end
    foreach (words[i]) begin
      if (i < model_popped.size() && model_popped[i] >= 0) begin
        int index;
        index = model_popped[i];
        if (!words[i][31] || int'(words[i][29:28]) != events[index].source
            || int'(words[i][23:16]) != events[index].seq % 256) begin
          fail($sformatf(
               "pop %0d read 0x%08x, expected source %0d seq %0d",
               i,
               words[i],
               events[index].source,
               events[index].seq
               ));
        end
        events[index].seq = -1000000;
      end
    end
    $display("  tts_stamp.fifo_stage: %0d pops met a write, %0d entries left, %0d/%0d/%0d dropped",
             pops_in_write, kept, lost[0], lost[1], lost[2]);
    fifo_check_registers(kept, lost[0] + lost[1] + lost[2] != 0, lost);
    if (ready != ready_count || overflow != overflow_count) begin
      fail($sformatf(
           "%0d TS_READY and %0d TS_OVERFLOW events, expected %0d and %0d",
           ready_count,
           overflow_count,
           ready,
           overflow
           ));
    end
    fifo_pop_all(kept);
    bus_lock();
    reg_write(TS_STATUS, 32'h0000_0100);
    bus_unlock();
  end
  $display("  tts_stamp.fifo_stage: %0d pops met a write into a full FIFO", pops_in_full_write);
  if (pops_in_full_write == 0) fail("no pop met a write into a full FIFO");
  for (int i = 0; i < 3; i++) expected[i].delete();
endtask

// Reset values, read-back, unused bits and refusals
task automatic test_regs();
  logic [31:0] value;
  logic [31:0] written;
  logic [31:0] rdata;
  bit refused;
  logic [REG_ADDR_W-1:0] readable[11];
  logic [31:0] reset_value[11];
  start_unit(3'b000);
  readable = '{
      TS_CTRL,
      TS_STATUS,
      TS_POP,
      TS_NS,
      TS_SEC_LO,
      TS_SEC_HI,
      TS_LOST,
      TX_DELAY,
      RX_DELAY,
      PULSE_DELAY,
      PULSE_CORR
  };
  reset_value = '{32'h100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bus_lock();
  for (int i = 0; i < 11; i++) begin
    reg_read(readable[i], value);
    if (value != reset_value[i]) begin
      fail($sformatf("0x%03x reads 0x%08x after reset", readable[i], value));
    end
  end

  // Read back the control register and the delays, with unused bits set
  for (int i = 0; i < 40; i++) begin
    written = 32'(rng.next64()) & ~32'h0000_1F00 | (32'(rng.range(1, 16)) << 8);
    reg_access(1'b1, TS_CTRL, written, rdata, refused);
    reg_read(TS_CTRL, value);
    if (refused || value != (written & 32'h0000_1F07)) begin
      fail($sformatf("TS_CTRL write 0x%08x reads 0x%08x", written, value));
    end
    for (int j = 7; j < 11; j++) begin
      written = 32'(rng.next64());
      reg_write(readable[j], written);
      reg_read(readable[j], value);
      if (value != written)
        fail($sformatf("0x%03x reads 0x%08x after 0x%08x", readable[j], value, written));
    end
  end

  // Refuse thresholds outside 1 to 16 and leave the register as it was
  reg_write(TS_CTRL, 32'h0000_0301);
  for (int threshold = 0; threshold < 32; threshold++) begin
    if (threshold >= 1 && threshold <= 16) continue;
    reg_access(1'b1, TS_CTRL, 32'(threshold) << 8 | 32'h6, rdata, refused);
    reg_read(TS_CTRL, value);
    if (!refused || value != 32'h0000_0301) begin
      fail($sformatf("threshold %0d was taken", threshold));
    end
  end

  // Refuse writes of read-only registers and every access to unknown addresses
  for (int i = 2; i < 7; i++) begin
    reg_access(1'b1, readable[i], 32'hFFFF_FFFF, rdata, refused);
    if (!refused) fail($sformatf("write of read-only 0x%03x taken", readable[i]));
  end
  for (logic [REG_ADDR_W-1:0] addr = 12'h22C; addr < 12'h300; addr += 4) begin
    reg_access(1'b1, addr, 32'hFFFF_FFFF, rdata, refused);
    if (!refused) fail($sformatf("write of unknown 0x%03x taken", addr));
    reg_access(1'b0, addr, 0, rdata, refused);
    if (!refused || rdata != 0) fail($sformatf("read of unknown 0x%03x taken", addr));
  end

  // Writes to the status register other than bit 8 change nothing and are not refused
  reg_access(1'b1, TS_STATUS, 32'hFFFF_FEFF, rdata, refused);
  reg_read(TS_STATUS, value);
  if (refused || value != 0) fail("TS_STATUS write without bit 8 was refused or changed it");
  bus_unlock();

  // Clear the delays and let a pulse use the correction once
  for (int j = 7; j < 11; j++) reg_write_locked(readable[j], 0);
  reg_write_locked(TS_CTRL, 32'h104);
  enable = 3'b100;
  set_delay(PULSE_CORR, 32'h0001_2345);
  pulse_at(rise_fs[cycle%HISTORY] + 3 * PERIOD_FS + PERIOD_FS / 3, 4 * PERIOD_FS);
  repeat (12) @(posedge clk);
  bus_lock();
  reg_read(PULSE_CORR, value);
  bus_unlock();
  if (value != 0) fail($sformatf("PULSE_CORR reads 0x%08x after a pulse", value));
  drain();
endtask

task automatic reg_write_locked(logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata);
  bus_lock();
  reg_write(addr, wdata);
  bus_unlock();
endtask

// Run pulses in the background until told to stop
bit pulses_on = 1'b0;

task automatic pulse_train(int gap_min, int gap_max);
  while (pulses_on) begin
    repeat (int'(rng.range(gap_min, gap_max))) @(posedge clk);
    pulse_at(rise_fs[cycle%HISTORY] + 2 * PERIOD_FS + rng.range(0, PERIOD_FS - 1), rng.range(
             PERIOD_FS * 6 / 10, PERIOD_FS * 10));
  end
endtask

// Core reset alone in the middle of traffic on all three sources
task automatic core_reset(int cycles);
  bus_lock();
  reset_request = cycles;
  wait (in_reset);
  wait (!in_reset);
  repeat (2) @(posedge clk);
  bus_unlock();
endtask

task automatic test_reset_core();
  dmtd_shift = 10;
  local_ppm = 2.0;
  start_position = 0.05;
  jitter_fs = 10000.0;
  start_unit(3'b111);
  enable_at_release = 3'b111;
  start_dmtd();
  popper_on = 1'b1;
  tx_rate = 0.03;
  rx_gap_min = 6;
  rx_gap_max = 60;
  rx_rate = 1.0;
  pulses_on = 1'b1;
  fork
    pulse_train(6, 60);
  join_none
  for (int reset = 0; reset < 12; reset++) begin
    run_cycles(rng.range(500, 3000));
    $display("  tts_stamp.reset_core: core reset %0d in cycle %0d", reset, cycle);
    core_reset(int'(rng.range(1, 20)));
  end
  run_cycles(3000);
  tx_rate   = 0.0;
  rx_rate   = 0.0;
  pulses_on = 1'b0;
  repeat (40) @(posedge clk);
  drain();
  $display("  tts_stamp.reset_core: %0d/%0d/%0d stamps read across 12 core resets", popped[TS_TX],
           popped[TS_RX], popped[TS_PULSE]);
endtask

// Reference reset alone in the middle of receive traffic, with marks just before and after it
task automatic test_reset_ref();
  dmtd_shift = 10;
  local_ppm = -2.0;
  start_position = 0.5;
  jitter_fs = 10000.0;
  start_unit(3'b010);
  start_dmtd();
  popper_on = 1'b1;
  rx_gap_min = 4;
  rx_gap_max = 40;
  rx_rate = 1.0;
  for (int reset = 0; reset < 40; reset++) begin
    run_cycles(rng.range(200, 1500));
    ref_reset_request = int'(rng.range(1, 20));
    wait (ref_reset_request == 0);
  end
  run_cycles(2000);
  rx_rate = 0.0;
  repeat (40) @(posedge clk);
  drain();
  $display(
      "  tts_stamp.reset_ref: %0d receive stamps across 40 reference resets, %0d marks ignored",
      popped[TS_RX], rx_ignored);
endtask

task automatic run_test(string name);
  case (name)
    "tx": test_tx();
    "pulse": test_pulse();
    "rx_sweep": rx_scenario(10, 20.0, 0.0, 10000.0, 16, 70000);
    "rx_2ppm_k10_rise": rx_scenario(10, 2.0, 0.95, 10000.0, 16, 50000);
    "rx_2ppm_k10_fall": rx_scenario(10, -2.0, 0.55, 10000.0, 16, 50000);
    "rx_2ppm_k14_rise": rx_scenario(14, 2.0, 0.90, 10000.0, 128, 110000);
    "rx_2ppm_k14_fall": rx_scenario(14, -2.0, 0.60, 10000.0, 128, 110000);
    "rx_addend": test_rx_addend();
    "rx_rules": test_rx_rules();
    "rx_2ppm_k14_slow": rx_scenario(14, -2.0, 0.10, 10000.0, 128, 110000);
    "rx_steep": test_rx_steep();
    "fifo": test_fifo();
    "fifo_stage": test_fifo_stage();
    "regs": test_regs();
    "reset_core": test_reset_core();
    "reset_ref": test_reset_ref();
    default: fail($sformatf("no test %s", name));
  endcase
endtask
