// Loop tests, included in LoopBench

localparam int JITTER_MS = 5;
localparam real JITTER_PLL_HZ = 10.0;
localparam real JITTER_DLL_HZ_DEFAULT = 5.0;
localparam real JITTER_SETTLE_S = 1.5;
localparam real JITTER_RUN_S = 20.0;
localparam real JITTER_TOLERANCE = 0.25;
localparam longint EDGE_TOLERANCE = 16;

function void base_cfg();
  cfg = '0;
  cfg.lock_window = 8'd20;
  cfg.lock_threshold = 16'sd16384;
  cfg.lock_lose = 16'sd12288;
  cfg.cn0_window = 8'd20;
  cfg.cn0_threshold = 16'd49152;
  cfg.cn0_lose = 16'd45056;
  cfg.bitsync_threshold = 8'd8;
  cfg.bitsync_margin = 8'd4;
  cfg.bit_fifo_level = 8'd16;
  for (int p = 0; p < NUM_PROFILES; p++)
    cfg.profile[p] = make_profile(1, 2, 10.0, 0, 0.0, 1, 2.0);
endfunction

function real seconds(longint samples);
  return real'(samples) / SAMPLE_RATE;
endfunction

function longint samples_of(real time_s);
  return longint'(time_s * SAMPLE_RATE);
endfunction

// Progress in signal time, one line a second
task run_for(string name, real time_s);
  longint stop;
  longint next_report;
  stop = sample + samples_of(time_s);
  next_report = sample + samples_of(1.0);
  while (sample < stop) begin
    run_to_sample(next_report < stop ? next_report : stop);
    if (sample >= next_report) begin
      $display("  loop.%s: %.1f s of signal, %0d dumps served, %0d errors", name, seconds(sample),
               commits, errors);
      next_report += samples_of(1.0);
    end
  end
endtask

function LoopSignal new_signal(real cn0_dbhz, int bit_phase);
  LoopSignal signal;
  real doppler;
  doppler = -4000.0 + 8000.0 * rng.uniform();
  signal = new(cn0_dbhz, doppler, 0, 0.0, rng.uniform(), bit_phase, rng.next64());
  return signal;
endfunction

// Read one status register of channel ch through the status port
task read_status(int ch, loop_stat_item_e item, output logic [31:0] value);
  stat_forced = 1;
  stat_force.valid = 1'b1;
  stat_force.channel = channel_t'(ch);
  stat_force.item = item;
  tick();
  tick();
  value = vif.stat;
endtask

// Return the committed alignment of channel ch in run tag, or -1
function int align_offset(int ch, run_tag_t tag);
  foreach (committed[i])
    if (committed[i].channel == ch && committed[i].update.tag == tag && committed[i].align)
      return int'(committed[i].align_update.ms_offset);
  return -1;
endfunction

static function int expected_bin(int bit_phase);
  return (MS_PER_BIT - bit_phase) % MS_PER_BIT;
endfunction

// Check the bits popped for channel ch against its signal, return the count
function int check_bits(string name, int ch, LoopSignal signal, longint after);
  int polarity;
  int total;
  longint edge_index;
  longint number;
  int symbol;
  polarity = 0;
  total = 0;
  foreach (popped[i]) begin
    if (int'(popped[i].channel) != ch || longint'(popped[i].end_index) < after) continue;
    number = signal.bit_number(longint'(popped[i].end_index) - EDGE_TOLERANCE);
    edge_index = signal.next_edge(longint'(popped[i].end_index) - EDGE_TOLERANCE);
    if (edge_index - (longint'(popped[i].end_index) + 1) > EDGE_TOLERANCE ||
        (longint'(popped[i].end_index) + 1) - edge_index > EDGE_TOLERANCE)
      error($sformatf("%s: channel %0d bit ends at %0d, signal edge at %0d", name, ch,
                      popped[i].end_index, edge_index));
    symbol = popped[i].sign ? -1 : 1;
    if (polarity == 0) polarity = symbol * signal.data_bit(number);
    if (symbol * polarity != signal.data_bit(number))
      error($sformatf("%s: channel %0d bit %0d ending at %0d has the wrong sign", name, ch,
                      number, popped[i].end_index));
    total++;
  end
  return total;
endfunction

// Count dumps made after the alignment that cover two data bits
function int straddled_dumps(int ch);
  int total;
  total = 0;
  if (channels[ch].aligned_at < 0) return 0;
  foreach (channels[ch].truths[i])
    if (channels[ch].truths[i].first_index > channels[ch].aligned_at &&
        channels[ch].truths[i].minority > EDGE_TOLERANCE)
      total++;
  return total;
endfunction

// Floating-point loops on the sum model against the thermal-noise formulas
task test_model_calibration();
  real JITTER_DLL_HZ;
  LoopChannel channel;
  LoopSignal signal;
  LoopFloatTracker tracker;
  LoopJitter carrier_jitter;
  LoopJitter code_jitter;
  real cn0_list[3];
  spacing_e spacing_list[3];
  real ratio_carrier;
  real ratio_code;
  real spacing_chips;
  bit passed;
  string reason;
  longint last;
  cn0_list = '{35.0, 40.0, 45.0};
  spacing_list = '{SPACING_HALF, SPACING_QUARTER, SPACING_TENTH};
  passed = 1;
  reason = "";
  if (!$value$plusargs("dll_hz=%f", JITTER_DLL_HZ)) JITTER_DLL_HZ = JITTER_DLL_HZ_DEFAULT;
  for (int condition = 0; condition < 9; condition++) begin
    signal = new(cn0_list[condition / 3], 1500.0 + 100.0 * condition, 0, 0.0, 0.0, 0,
                 64'd100 + condition);
    channel = new(condition, 64'd200 + condition);
    channel.dump_ms[0] = JITTER_MS;
    channel.keep_log = 0;
    channel.start(0, signal, 0, 64'(longint'(signal.code_rate * 4294967296.0)),
                  int'(longint'(signal.carrier_rate * 4294967296.0)), 0,
                  spacing_list[condition % 3], 0);
    channel.bit_synced = 1;
    channel.open_dump();
    tracker = new(JITTER_PLL_HZ, JITTER_DLL_HZ, signal.doppler_hz);
    carrier_jitter = new();
    code_jitter = new();
    last = samples_of(JITTER_SETTLE_S + JITTER_RUN_S);
    for (longint index = SAMPLES_PER_MS; index < last; index += SAMPLES_PER_MS) begin
      channel.advance_to(index + 1);
      if (channel.mailbox_pending) begin
        channel.mailbox_pending = 0;
        channel.take_update(tracker.serve(channel.mailbox, channel_t'(condition),
                                          channel.half_spacing_chips(channel.spacing)), index);
        if (index > samples_of(JITTER_SETTLE_S)) begin
          carrier_jitter.add(channel.mailbox_truth.phase_error * 6.283185307179586);
          code_jitter.add(channel.mailbox_truth.code_error);
        end
      end
    end
    spacing_chips = 2.0 * channel.half_spacing_chips(spacing_list[condition % 3]);
    ratio_carrier = carrier_jitter.sigma() /
        LoopFormula::pll_sigma(JITTER_PLL_HZ, cn0_list[condition / 3], JITTER_MS * 1.0e-3);
    ratio_code = code_jitter.sigma() / LoopFormula::dll_sigma(
        JITTER_DLL_HZ, cn0_list[condition / 3], JITTER_MS * 1.0e-3, spacing_chips);
    $display("  loop.model_calibration: %.0f dB-Hz, %.2f chip: carrier ratio %.3f, code ratio %.3f",
             cn0_list[condition / 3], spacing_chips, ratio_carrier, ratio_code);
    if (ratio_carrier < 1.0 - JITTER_TOLERANCE || ratio_carrier > 1.0 + JITTER_TOLERANCE ||
        ratio_code < 1.0 - JITTER_TOLERANCE || ratio_code > 1.0 + JITTER_TOLERANCE) begin
      passed = 0;
      reason = "floating-point loop outside 25% of the formulas";
    end
  end
  finish("model_calibration", passed, reason);
endtask

// Use case 3: jitter of the RTL loops at three C/N0 and three spacings
task test_jitter();
  real JITTER_DLL_HZ;
  LoopSignal signals[9];
  LoopJitter carrier_jitter;
  LoopJitter code_jitter;
  real cn0_list[3];
  spacing_e spacing_list[3];
  int first_dump[9];
  real formula_carrier;
  real formula_code;
  real ratio_carrier;
  real ratio_code;
  real spacing_chips;
  bit passed;
  string reason;
  cn0_list = '{35.0, 40.0, 45.0};
  spacing_list = '{SPACING_HALF, SPACING_QUARTER, SPACING_TENTH};
  passed = 1;
  reason = "";
  if (!$value$plusargs("dll_hz=%f", JITTER_DLL_HZ)) JITTER_DLL_HZ = JITTER_DLL_HZ_DEFAULT;

  base_cfg();
  cfg.profile[0] = make_profile(JITTER_MS, 2, JITTER_PLL_HZ, 0, 0.0, 1, JITTER_DLL_HZ);
  reset(4);
  for (int ch = 0; ch < 9; ch++) begin
    signals[ch] = new_signal(cn0_list[ch / 3], rng.below(MS_PER_BIT));
    start_channel(ch, signals[ch], spacing_list[ch % 3], 0, 2.0, 0.02);
    channels[ch].keep_log = 1;
  end

  run_for("jitter", JITTER_SETTLE_S);
  for (int ch = 0; ch < 9; ch++) begin
    first_dump[ch] = channels[ch].truths.size();
    if (!model.states[ch].align_sent) begin
      passed = 0;
      reason = $sformatf("channel %0d not bit synced after %.1f s", ch, JITTER_SETTLE_S);
    end
  end
  ever_lost = '0;
  run_for("jitter", JITTER_RUN_S);

  for (int ch = 0; ch < 9; ch++) begin
    carrier_jitter = new();
    code_jitter = new();
    for (int i = first_dump[ch]; i < channels[ch].truths.size(); i++) begin
      if (int'(channels[ch].dumps[i].length_ms) != JITTER_MS) continue;
      carrier_jitter.add(channels[ch].truths[i].phase_error * 6.283185307179586);
      code_jitter.add(channels[ch].truths[i].code_error);
    end
    spacing_chips = 2.0 * channels[ch].half_spacing_chips(spacing_list[ch % 3]);
    formula_carrier = LoopFormula::pll_sigma(JITTER_PLL_HZ, cn0_list[ch / 3], JITTER_MS * 1.0e-3);
    formula_code = LoopFormula::dll_sigma(JITTER_DLL_HZ, cn0_list[ch / 3], JITTER_MS * 1.0e-3,
                                          spacing_chips);
    ratio_carrier = carrier_jitter.sigma() / formula_carrier;
    ratio_code = code_jitter.sigma() / formula_code;
    $display("  loop.jitter: %.0f dB-Hz, %.2f chip, %0d dumps: carrier %.4f rad (formula %.4f, ratio %.3f), code %.5f chip (formula %.5f, ratio %.3f)",
             cn0_list[ch / 3], spacing_chips, carrier_jitter.count(), carrier_jitter.sigma(),
             formula_carrier, ratio_carrier, code_jitter.sigma(), formula_code, ratio_code);
    if (carrier_jitter.count() < 100 || ratio_carrier < 1.0 - JITTER_TOLERANCE ||
        ratio_carrier > 1.0 + JITTER_TOLERANCE || ratio_code < 1.0 - JITTER_TOLERANCE ||
        ratio_code > 1.0 + JITTER_TOLERANCE) begin
      passed = 0;
      reason = $sformatf("channel %0d jitter outside 25%% of the formulas", ch);
    end
  end
  if (ever_lost != '0) begin
    passed = 0;
    reason = $sformatf("lock lost on channels %h", ever_lost);
  end
  if (late_updates() != 0) begin
    passed = 0;
    reason = $sformatf("%0d updates arrived after their apply index", late_updates());
  end
  finish("jitter", passed, reason);
endtask

// Bit sync bin, data bits and bit-edge dumps for each dump length
task test_bitsync();
  int aligned;
  int lengths[6];
  LoopSignal signals[6];
  int phases[6];
  int offset;
  int bits;
  bit passed;
  string reason;
  longint pass_start;
  lengths = '{1, 2, 4, 5, 10, 20};
  passed = 1;
  reason = "";
  base_cfg();
  reset(4);
  for (int pass = 0; pass < 2; pass++) begin
    for (int p = 0; p < 4; p++)
      if (pass * 4 + p < 6)
        cfg.profile[p] = make_profile(lengths[pass * 4 + p], 2, 10.0, 0, 0.0, 1, 2.0);
    popped.delete();
    pass_start = sample;
    for (int p = 0; p < 4 && pass * 4 + p < 6; p++) begin
      phases[pass * 4 + p] = rng.below(MS_PER_BIT);
      signals[pass * 4 + p] = new_signal(45.0, phases[pass * 4 + p]);
      start_channel(p, signals[pass * 4 + p], spacing_e'(p % 3), PROFILE_W'(p), 2.0, 0.02);
    end
    run_for("bitsync", 2.0);

    for (int p = 0; p < 4 && pass * 4 + p < 6; p++) begin
      offset = align_offset(p, channels[p].tag);
      if (offset != expected_bin(phases[pass * 4 + p])) begin
        passed = 0;
        reason = $sformatf("%0d ms dumps: aligned at bin %0d, signal edge in bin %0d",
                           lengths[pass * 4 + p], offset, expected_bin(phases[pass * 4 + p]));
      end
      if (straddled_dumps(p) != 0) begin
        passed = 0;
        reason = $sformatf("%0d ms dumps: %0d dumps straddle a bit edge after bit sync",
                           lengths[pass * 4 + p], straddled_dumps(p));
      end
      bits = check_bits("bitsync", p, signals[pass * 4 + p], pass_start);
      $display("  loop.bitsync: %0d ms dumps, bin %0d (signal %0d), %0d bits checked, %0d straddling dumps",
               lengths[pass * 4 + p], offset, expected_bin(phases[pass * 4 + p]), bits,
               straddled_dumps(p));
      if (bits < 50) begin
        passed = 0;
        reason = $sformatf("%0d ms dumps: only %0d data bits", lengths[pass * 4 + p], bits);
      end
      stop_channel(p);
    end
    run_cycles(4);
  end
  aligned = 0;
  foreach (committed[i]) if (committed[i].align) aligned++;
  $display("  loop.bitsync: %0d alignments, %0d of them with a rate update that matched the model",
           aligned, align_rates_checked);
  if (aligned != 6 || align_rates_checked != aligned) begin
    passed = 0;
    reason = $sformatf("%0d alignments, %0d rate updates of alignment dumps matched the model",
                       aligned, align_rates_checked);
  end
  finish("bitsync", passed, reason);
endtask

// A histogram bin that reaches 255 without alignment stays there
task test_bitsync_saturation();
  LoopSignal signal;
  bit passed;
  string reason;
  int bin;
  logic [31:0] flags;
  passed = 1;
  reason = "";
  base_cfg();
  cfg.bitsync_threshold = 8'd255;
  cfg.bitsync_margin = 8'd255;
  reset(4);
  signal = new_signal(33.0, 6);
  signal.alternate = 1;
  start_channel(0, signal, SPACING_HALF, 0, 2.0, 0.02);
  run_for("bitsync_saturation", 7.0);
  bin = expected_bin(6);
  read_status(0, STAT_FLAGS, flags);
  $display("  loop.bitsync_saturation: bin %0d has %0d sign changes, runner-up %0d, status bin %0d",
           bin, model.states[0].hist[bin], model.states[0].second_count, flags[12:8]);
  if (model.states[0].hist[bin] != 255 || model.states[0].lead_bin != bin) begin
    passed = 0;
    reason = $sformatf("bin %0d holds %0d changes, lead bin %0d", bin, model.states[0].hist[bin],
                       model.states[0].lead_bin);
  end
  if (model.states[0].align_sent || model.states[0].second_count == 0) begin
    passed = 0;
    reason = "the run aligned or had no runner-up, so saturation was not reached alone";
  end
  finish("bitsync_saturation", passed, reason);
endtask

// Phase lock and power ratios of prompts at +angle and -angle, as the engine computes them
function void held_ratios(real angle, output longint r, output longint mu);
  longint i;
  longint q;
  i = longint'(HELD_AMPLITUDE * $cos(angle));
  q = longint'(HELD_AMPLITUDE * $sin(angle));
  r = LoopModel::sgn(i * i - q * q) * LoopModel::div_q15(LoopModel::abs64(i * i - q * q),
                                                         i * i + q * q);
  mu = LoopModel::div_q15(4 * i * i, 2 * (i * i + q * q));
endfunction

// A prompt that sits on the declare thresholds must not make the lock flags chatter. Blocks of
// five dumps alternate between 20 and 24 degrees of phase error, which puts the phase lock and
// power ratios just above and just below the declare thresholds, and the lose thresholds lie
// below both. Each flag may rise once and must not fall. Then a 35 degree error must drop both.
localparam int HOLD_BLOCK = 5;
localparam int HOLD_DUMPS = 400;
localparam int HOLD_DROP_DUMPS = 20;

task test_lock_hysteresis();
  LoopSignal signal;
  longint r_above;
  longint r_below;
  longint mu_above;
  longint mu_below;
  int carrier_rises;
  int carrier_falls;
  int code_rises;
  int code_falls;
  int lost_pulses;
  int block;
  bit judged;
  logic carrier_last;
  logic code_last;
  bit passed;
  string reason;
  passed = 1;
  reason = "";
  base_cfg();
  held_ratios(20.0 * 3.14159265358979 / 180.0, r_above, mu_above);
  held_ratios(24.0 * 3.14159265358979 / 180.0, r_below, mu_below);
  cfg.lock_window = 8'd1;
  cfg.cn0_window = 8'd1;
  cfg.lock_threshold = THRESHOLD_W'((r_above + r_below) / 2);
  cfg.lock_lose = THRESHOLD_W'((r_above + r_below) / 2 - (r_above - r_below));
  cfg.cn0_threshold = THRESHOLD_W'((mu_above + mu_below) / 2);
  cfg.cn0_lose = THRESHOLD_W'((mu_above + mu_below) / 2 - (mu_above - mu_below));
  $display("  loop.lock_hysteresis: phase lock ratio %0d and %0d, declare %0d, lose %0d",
           r_above, r_below, int'(cfg.lock_threshold), int'(cfg.lock_lose));
  $display("  loop.lock_hysteresis: power ratio %0d and %0d, declare %0d, lose %0d", mu_above,
           mu_below, int'(cfg.cn0_threshold), int'(cfg.cn0_lose));
  reset(4);
  signal = new_signal(50.0, 0);
  start_channel(0, signal, SPACING_HALF, 0, 2.0, 0.02);
  held_channel = 0;
  held_serial = -1;
  held_dumps = 0;
  held_angle = 20.0 * 3.14159265358979 / 180.0;

  // Count flag edges and lock-lost pulses while the prompt straddles the thresholds
  carrier_rises = 0;
  carrier_falls = 0;
  code_rises = 0;
  code_falls = 0;
  lost_pulses = 0;
  judged = 0;
  carrier_last = 1'b0;
  code_last = 1'b0;
  while (commits < HOLD_DUMPS + HOLD_DROP_DUMPS) begin
    block = held_dumps / HOLD_BLOCK;
    if (held_dumps >= HOLD_DUMPS) held_angle = 35.0 * 3.14159265358979 / 180.0;
    else held_angle = (block % 2 == 0 ? 20.0 : 24.0) * 3.14159265358979 / 180.0;
    tick();
    if (vif.carrier_lock[0] && !carrier_last) carrier_rises++;
    if (!vif.carrier_lock[0] && carrier_last) carrier_falls++;
    if (vif.code_lock[0] && !code_last) code_rises++;
    if (!vif.code_lock[0] && code_last) code_falls++;
    if (vif.lock_lost[0]) lost_pulses++;
    carrier_last = vif.carrier_lock[0];
    code_last = vif.code_lock[0];
    if (commits == HOLD_DUMPS && !judged) begin
      judged = 1;
      $display("  loop.lock_hysteresis: %0d dumps on the thresholds, carrier lock rose %0d and fell %0d times, code lock rose %0d and fell %0d times, %0d lock-lost pulses",
               commits, carrier_rises, carrier_falls, code_rises, code_falls, lost_pulses);
      if (carrier_rises > 1 || code_rises > 1 || carrier_falls > 0 || code_falls > 0 ||
          lost_pulses > 0) begin
        passed = 0;
        reason = $sformatf("%0d and %0d lock transitions and %0d lock-lost pulses on the thresholds",
                           carrier_rises + carrier_falls, code_rises + code_falls, lost_pulses);
      end
      if (carrier_rises == 0 || code_rises == 0) begin
        passed = 0;
        reason = "a lock flag was never declared";
      end
    end
  end
  held_channel = -1;
  $display("  loop.lock_hysteresis: after %0d dumps at 35 degrees, carrier lock %b, code lock %b, %0d lock-lost pulses in all",
           HOLD_DROP_DUMPS, vif.carrier_lock[0], vif.code_lock[0], lost_pulses);
  if (vif.carrier_lock[0] || vif.code_lock[0] || lost_pulses == 0) begin
    passed = 0;
    reason = "the locks did not fall below the lose thresholds";
  end
  finish("lock_hysteresis", passed, reason);
endtask

// Use case 5: a profile change mid-bit on one channel while others track
task test_profile_change();
  LoopSignal signals[4];
  bit passed;
  string reason;
  passed = 1;
  reason = "";
  base_cfg();
  cfg.profile[0] = make_profile(1, 2, 10.0, 0, 0.0, 1, 2.0);
  cfg.profile[1] = make_profile(20, 2, 10.0, 0, 0.0, 1, 2.0);
  cfg.profile[2] = make_profile(5, 3, 12.0, 1, 2.0, 2, 1.0);
  reset(4);
  for (int ch = 0; ch < 4; ch++) begin
    signals[ch] = new_signal(42.0, rng.below(MS_PER_BIT));
    start_channel(ch, signals[ch], spacing_e'(ch % 3), 0, 2.0, 0.02);
  end
  run_for("profile_change", 1.5);
  for (int ch = 0; ch < 4; ch++)
    if (!(model.states[ch].carrier_lock && model.states[ch].code_lock)) begin
      passed = 0;
      reason = $sformatf("channel %0d not locked before the change", ch);
    end
  ever_lost = '0;

  // Move channel 2 to 20 ms dumps at ms 1 of a bit
  while (!(channels[2].ms_in_bit == 1 && channels[2].bit_synced)) tick();
  channels[2].set_profile(1);
  $display("  loop.profile_change: channel 2 to profile 1 at sample %0d, ms %0d of its bit",
           sample, channels[2].ms_in_bit);
  run_for("profile_change", 1.0);

  // Move channel 3 to the third-order profile and channel 2 back, both mid-bit
  while (!(channels[3].ms_in_bit == 7)) tick();
  channels[3].set_profile(2);
  while (!(channels[2].ms_in_bit == 13)) tick();
  channels[2].set_profile(0);
  $display("  loop.profile_change: channel 3 to profile 2 and channel 2 to profile 0 mid-bit");
  run_for("profile_change", 1.5);

  for (int ch = 0; ch < 4; ch++)
    if (!(model.states[ch].carrier_lock && model.states[ch].code_lock)) begin
      passed = 0;
      reason = $sformatf("channel %0d not locked after the changes", ch);
    end
  if (ever_lost != '0) begin
    passed = 0;
    reason = $sformatf("lock lost on channels %h", ever_lost);
  end
  if (channels[2].profile != 0 || channels[3].profile != 2) begin
    passed = 0;
    reason = "profile changes not taken";
  end
  finish("profile_change", passed, reason);
endtask

// Idle and restart of a channel with its dump in service
task test_idle_restart();
  LoopSignal signals[4];
  LoopSignal next_run;
  int phases[4];
  int latency;
  int dropped;
  int offset;
  bit passed;
  string reason;
  passed = 1;
  reason = "";
  base_cfg();
  cfg.bitsync_threshold = 8'd12;
  cfg.bitsync_margin = 8'd6;
  reset(4);
  phases = '{3, 11, 16, 7};
  for (int ch = 0; ch < 4; ch++) begin
    signals[ch] = new_signal(45.0, ch == 1 ? phases[0] : rng.below(MS_PER_BIT));
    start_channel(ch, signals[ch], SPACING_HALF, 0, 2.0, 0.02);
  end
  run_for("idle_restart", 0.3);

  // Idle channel 1 in the cycle after the engine selects it, before its pop
  while (!(vif.mbox_sel == 1 && vif.mbox_track[1] && !vif.mbox_pop && sel_changed)) tick();
  stop_channel(1);
  tick();
  $display("  loop.idle_restart: channel 1 idle in the cycle after its select, pop %b", vif.mbox_pop);
  run_cycles(20);
  next_run = new_signal(45.0, phases[0]);
  start_channel(1, next_run, SPACING_HALF, 0, 2.0, 0.02);
  run_for("idle_restart", 0.3);

  for (int round = 1; round < 4; round++) begin
    // Wait for the engine to take a dump of channel 1
    latency = last_latency[1];
    while (last_pop_cycle[1] != cycle - 1) tick();
    if (round == 1) begin
      tick();
      stop_channel(1);
      $display("  loop.idle_restart: channel 1 idle one cycle after its pop, histogram bin %0d at %0d",
               model.states[1].lead_bin, model.states[1].lead_count);
    end else if (round == 2) begin
      repeat (latency - 1) tick();
      stop_channel(1);
      dropped = channels[1].dropped_updates;
      tick();
      $display("  loop.idle_restart: channel 1 idle %0d cycles after its pop, with its expected update, %0d stale update dropped",
               latency, channels[1].dropped_updates - dropped);
    end else begin
      repeat (latency - 2) tick();
      stop_channel(1);
      $display("  loop.idle_restart: channel 1 idle %0d cycles after its pop, one cycle before its expected update",
               latency - 1);
    end
    tick();
    run_cycles(20);
    next_run = new_signal(45.0, phases[round]);
    start_channel(1, next_run, SPACING_HALF, 0, 2.0, 0.02);
    run_for("idle_restart", 1.2);
    offset = align_offset(1, channels[1].tag);
    $display("  loop.idle_restart: run %0d aligned at bin %0d, signal edge in bin %0d", round + 1,
             offset, expected_bin(phases[round]));
    if (offset != expected_bin(phases[round])) begin
      passed = 0;
      reason = $sformatf("run %0d aligned at bin %0d, signal edge in bin %0d", round + 1, offset,
                         expected_bin(phases[round]));
    end
  end
  finish("idle_restart", passed, reason);
endtask

// Data-bit FIFO overflow, empty pops and flush
task test_bit_fifo();
  LoopSignal signals[8];
  bit passed;
  string reason;
  int level_seen;
  passed = 1;
  reason = "";
  base_cfg();
  cfg.profile[0] = make_profile(20, 2, 10.0, 0, 0.0, 1, 2.0);
  cfg.bitsync_threshold = 8'd4;
  cfg.bitsync_margin = 8'd2;
  reset(4);
  pop_policy = 0;
  for (int ch = 0; ch < 8; ch++) begin
    signals[ch] = new_signal(45.0, rng.below(MS_PER_BIT));
    start_channel(ch, signals[ch], SPACING_QUARTER, 0, 2.0, 0.02);
  end

  // Fill past the depth without popping
  while (overflows_expected < 12 && sample < samples_of(5.0)) run_cycles(1000);
  level_seen = int'(vif.bit_level);
  $display("  loop.bit_fifo: level %0d, %0d bits dropped, %0d overflow pulses", level_seen,
           overflows_expected, overflows_seen);
  if (overflows_expected < 12 || level_seen != mrl_loop_pkg::BIT_FIFO_DEPTH) begin
    passed = 0;
    reason = $sformatf("FIFO did not fill (level %0d, %0d dropped)", level_seen,
                       overflows_expected);
  end

  // Drain, then pop an empty FIFO
  pop_policy = 1;
  run_cycles(40);
  if (fifo.size() != 0) begin
    passed = 0;
    reason = "FIFO not empty after 40 pops";
  end
  warp = 0;
  run_cycles(20);
  warp = 1;
  $display("  loop.bit_fifo: drained, %0d pops of an empty FIFO checked", 20);

  // Flush in every cycle for a while, so pushes meet flushes
  pop_policy = 0;
  run_for("bit_fifo", 0.1);
  $display("  loop.bit_fifo: level %0d before the flush", fifo.size());
  flush_pushes = 0;
  while (flush_pushes < 8 && sample < samples_of(10.0)) begin
    flush_request = 1;
    tick();
  end
  $display("  loop.bit_fifo: flushed in every cycle to %.2f s of signal, %0d pushes met a flush",
           seconds(sample), flush_pushes);
  if (flush_pushes < 8) begin
    passed = 0;
    reason = "no push met a flush";
  end
  if (overflows_seen != overflows_expected) begin
    passed = 0;
    reason = $sformatf("%0d overflow pulses for %0d dropped bits", overflows_seen,
                       overflows_expected);
  end
  finish("bit_fifo", passed, reason);
endtask

// Reset with the engine busy, and inputs in the first cycle after it
task test_reset();
  LoopSignal signals[NUM_CHANNELS];
  bit passed;
  string reason;
  longint first_pop;
  passed = 1;
  reason = "";
  base_cfg();
  reset(4);
  start_together(signals);
  run_for("reset", 0.05);

  // Reset a few dumps into a burst of sixteen
  warp = 0;
  while (inflight_count() == 0) tick();
  first_pop = cycle;
  run_cycles(300);
  $display("  loop.reset: reset %0d cycles into a burst, %0d dumps served, %0d in service, %0d waiting",
           cycle - first_pop, commits, inflight_count(), pending_count());
  // Drive an init into channel 2 during reset, which must not be taken
  reset_init_valid = 1;
  reset_init.channel = channel_t'(2);
  reset_init.tag = channels[2].tag;
  reset_init.carrier_step = 32'sd123456789;
  reset_init.code_step = 32'd300000000;
  in_reset = 1;
  run_cycles(6);
  in_reset = 0;
  reset_init_valid = 0;
  model = new();
  clear_scoreboard();

  // First cycle after reset: inits, a status read, a bit pop and pending dumps
  for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
    loop_init_t init;
    if (ch == 2) continue;
    init.channel = channel_t'(ch);
    init.tag = channels[ch].tag;
    init.carrier_step = NCO_W'(longint'(signals[ch].carrier_rate * 4294967296.0));
    init.code_step = NCO_W'(268435456 + LoopModel::aid(longint'(init.carrier_step)));
    init_queue.push_back(init);
  end
  stat_forced = 1;
  stat_force.valid = 1'b1;
  stat_force.channel = channel_t'(0);
  stat_force.item = STAT_FLAGS;
  $display("  loop.reset: released with %0d dumps pending", pending_count());
  tick();
  warp = 1;
  run_for("reset", 0.5);
  if (commits < NUM_CHANNELS * 400) begin
    passed = 0;
    reason = $sformatf("only %0d dumps served after reset", commits);
  end
  for (int ch = 0; ch < NUM_CHANNELS; ch++)
    if (ch != 2 && !model.states[ch].carrier_lock) begin
      passed = 0;
      reason = $sformatf("channel %0d not locked again after reset", ch);
    end
  finish("reset", passed, reason);
endtask

// Start every channel on the same code phase and Doppler, so that their dumps come together
function void start_together(ref LoopSignal signals[NUM_CHANNELS]);
  longint unsigned phase;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
    signals[ch] = new(45.0, 1000.0, 0, 0.0, rng.uniform(), rng.below(MS_PER_BIT), rng.next64());
    start_channel(ch, signals[ch], spacing_e'(ch % 3), 0, 0.0, 0.0);
  end
  phase = channels[0].code_position;
  for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
    channels[ch].code_position = phase;
    signals[ch].start_chips = signals[0].start_chips;
  end
endfunction

function int pending_count();
  int total;
  total = 0;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) if (channels[ch].mailbox_pending) total++;
  return total;
endfunction

// Sixteen dumps at once, in real time
task test_service_bound();
  LoopSignal signals[NUM_CHANNELS];
  int made;
  bit passed;
  string reason;
  passed = 1;
  reason = "";
  base_cfg();
  reset(4);
  warp = 0;
  start_together(signals);
  while (sample < samples_of(0.03)) begin
    run_cycles(FRAME_CYCLES * SAMPLES_PER_MS);
    $display("  loop.service_bound: %.0f ms, %0d dumps served, longest service %0d cycles, longest wait to commit %0d cycles",
             seconds(sample) * 1000.0, commits, max_service, max_pending_to_commit);
  end
  made = 0;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) made += channels[ch].dumps.size();
  if (commits + NUM_CHANNELS < made || commits < NUM_CHANNELS * 25) begin
    passed = 0;
    reason = $sformatf("%0d dumps made, %0d served", made, commits);
  end
  if (max_pending_to_commit > NUM_CHANNELS * SERVICE_CYCLES) begin
    passed = 0;
    reason = $sformatf("a dump waited %0d cycles", max_pending_to_commit);
  end
  if (late_updates() != 0) begin
    passed = 0;
    reason = $sformatf("%0d updates arrived after their apply index", late_updates());
  end
  warp = 1;
  finish("service_bound", passed, reason);
endtask

// Random profiles, settings, signals and channel events, checked on every dump
task test_random(string name = "random", bit need_clamps = 0);
  LoopSignal signal;
  loop_init_t stale;
  int stale_inits;
  int wild_inits;
  int lengths[6];
  int event_kind;
  int ch;
  int aligns;
  int pushes;
  bit passed;
  string reason;
  lengths = '{1, 2, 4, 5, 10, 20};
  passed = 1;
  stale_inits = 0;
  wild_inits = 0;
  cfg = '0;
  for (int p = 0; p < NUM_PROFILES; p++)
    cfg.profile[p] = make_profile(lengths[rng.below(6)], 1 + rng.below(3),
                                  5.0 + 15.0 * rng.uniform(), rng.below(3),
                                  1.0 + 5.0 * rng.uniform(), 1 + rng.below(2),
                                  0.5 + 3.0 * rng.uniform());
  cfg.lock_window = 8'(1 + rng.below(40));
  cfg.lock_threshold = 16'(rng.below(32768));
  cfg.cn0_window = 8'(rng.below(40));
  cfg.cn0_threshold = 16'(40000 + rng.below(25000));

  // Lose thresholds mostly below the declare thresholds, and sometimes above them
  cfg.lock_lose = 16'(int'(cfg.lock_threshold) - 8192 + rng.below(10240));
  cfg.cn0_lose = 16'(int'(cfg.cn0_threshold) - 8192 + rng.below(10240));
  cfg.bitsync_threshold = 8'(3 + rng.below(8));
  cfg.bitsync_margin = 8'(1 + rng.below(4));
  reset(4);
  pop_policy = 2;
  corner_percent = 2;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    signal = new_signal(25.0 + 30.0 * rng.uniform(), rng.below(MS_PER_BIT));
    start_channel(c, signal, spacing_e'(rng.below(3)), PROFILE_W'(rng.below(NUM_PROFILES)),
                  -20.0 + 40.0 * rng.uniform(), -0.2 + 0.4 * rng.uniform());
  end
  for (int step = 0; step < 24; step++) begin
    run_to_sample(sample + samples_of(0.1));
    event_kind = rng.below(6);
    if (event_kind == 4) event_kind = 2;
    ch = rng.below(NUM_CHANNELS);
    case (event_kind)
      0: channels[ch].set_profile(PROFILE_W'(rng.below(NUM_PROFILES)));
      1: channels[ch].set_spacing(spacing_e'(rng.below(3)));
      2: begin
        stop_channel(ch);
        tick();
        signal = new_signal(25.0 + 30.0 * rng.uniform(), rng.below(MS_PER_BIT));
        stale.channel = channel_t'(ch);
        stale.tag = channels[ch].tag;
        stale.carrier_step = NCO_W'(rng.next64());
        stale.code_step = NCO_W'(rng.next64());
        if (rng.below(3) == 0) init_queue.push_back(stale);
        start_channel(ch, signal, spacing_e'(rng.below(3)), PROFILE_W'(rng.below(NUM_PROFILES)),
                      -20.0 + 40.0 * rng.uniform(), -0.2 + 0.4 * rng.uniform());

        // An init with the tag of the idle period replaces the good one and is never used, and
        // a wild init drives the integrators and rates into saturation
        case (rng.below(4))
          0: begin
            init_queue.push_back(stale);
            stale_inits++;
          end
          1: begin
            stale.tag = channels[ch].tag;
            if (rng.below(2) == 0) begin
              stale.carrier_step = rng.below(2) == 0 ? 32'sh7FFF_FFFF : 32'sh8000_0000;
              stale.code_step = 32'hFFFF_FFFF;
            end
            init_queue.push_back(stale);
            wild_inits++;
          end
          default: ;
        endcase
      end
      3: flush_request = 1;
      default: ;
    endcase
    if (step % 8 == 7)
      $display("  loop.%s: %.1f s of signal, %0d dumps served, %0d errors", name, seconds(sample),
               commits, errors);
  end
  aligns = 0;
  pushes = 0;
  foreach (committed[i]) begin
    if (committed[i].align) aligns++;
    if (committed[i].push) pushes++;
  end
  $display("  loop.%s: %0d dumps, %0d with edge values, %0d alignments, %0d data bits, %0d lock-lost pulses, %0d stale and %0d wild inits",
           name, commits, corner_dumps, aligns, pushes, lock_lost_count, stale_inits, wild_inits);
  $display("  loop.%s: model clamps, %0d of 64-bit integrators and %0d of 32-bit rates", name,
           LoopModel::clamps_64, LoopModel::clamps_32);
  $display("  loop.%s: %0d status reads, %0d during a service and %0d within 16 cycles after an update",
           name, stat_reads, stat_reads_in_service, stat_reads_after_update);
  corner_percent = 0;

  // The seeded runs are there to reach the clamps, so a run without both kinds fails
  reason = "too few dumps served";
  if (commits > 1000 && need_clamps && (LoopModel::clamps_64 == 0 || LoopModel::clamps_32 == 0)) begin
    reason = $sformatf("%0d integrator and %0d rate clamps, the run must reach both",
                       LoopModel::clamps_64, LoopModel::clamps_32);
    passed = 0;
  end
  finish(name, passed && commits > 1000, reason);
endtask

task run(string test);
  int run_seed;
  cycle = 0;
  sample = 0;
  frame_phase = 0;
  last_activity = 0;
  in_reset = 0;
  if (test == "model_calibration" || test == "all") test_model_calibration();
  if (test == "random" || test == "all") test_random();
  if ($sscanf(test, "random_seed%d", run_seed) == 1) begin
    reseed(run_seed);
    test_random(test, 1);
  end
  if (test == "bitsync" || test == "all") test_bitsync();
  if (test == "bitsync_saturation" || test == "all") test_bitsync_saturation();
  if (test == "lock_hysteresis" || test == "all") test_lock_hysteresis();
  if (test == "profile_change" || test == "all") test_profile_change();
  if (test == "idle_restart" || test == "all") test_idle_restart();
  if (test == "bit_fifo" || test == "all") test_bit_fifo();
  if (test == "reset" || test == "all") test_reset();
  if (test == "service_bound" || test == "all") test_service_bound();
  if (test == "jitter" || test == "all") test_jitter();
endtask
