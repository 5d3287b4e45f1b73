// Loop bench: correlator driver, scoreboard and time base

class LoopBench;
  localparam real SAMPLE_RATE = 16.368e6;
  localparam int SERVICE_CYCLES = 256;
  localparam int QUIET_CYCLES = 8;

  virtual loop_if vif;
  LoopChannel channels[NUM_CHANNELS];
  LoopModel model;
  loop_cfg_t cfg;
  LoopRng rng;
  int seed;

  // Time base
  longint cycle;
  longint sample;
  int frame_phase;
  bit warp;
  longint warp_limit;
  longint last_activity;

  // Inputs for the next cycle
  int driven_serial[NUM_CHANNELS];
  ch_status_t driven_status[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] idle_pulse;
  loop_init_t init_queue[$];
  bit flush_request;
  int pop_policy;            // 0 never, 1 whenever valid, 2 at random
  bit in_reset;
  int corner_percent;        // dumps whose sums are replaced by edge values
  int corner_serial[NUM_CHANNELS];
  int corner_dumps;
  bit reset_init_valid;
  loop_init_t reset_init;
  int last_served;
  longint last_pop_any;
  channel_t sel_last;
  bit sel_changed;

  // Prompt sums set by a test, at angle +angle and -angle on alternate dumps of one channel
  int held_channel;
  int held_serial;
  int held_dumps;
  real held_angle;

  // Scoreboard state
  LoopOutcome inflight[NUM_CHANNELS][$];
  data_bit_t fifo[$];
  bit fifo_pop_last;
  bit fifo_flush_last;
  int errors;
  int max_reports;
  string first_error;
  longint commits;
  longint pops;
  int overflows_expected;
  int flush_pushes;
  int overflows_seen;
  longint max_service;
  logic [NUM_CHANNELS-1:0] ever_lost;
  int lock_lost_count;

  // Status reads: one request in about two cycles, reset included, half of them to the channel in
  // service, and the answer checked in the next cycle and every cycle after until the next request
  LoopRng stat_rng;
  bit stat_enable;
  bit stat_forced;
  loop_stat_req_t stat_force;
  loop_stat_req_t stat_asked;
  logic [31:0] stat_expected;
  longint stat_reads;
  longint stat_reads_in_service;
  longint stat_reads_after_update;
  longint last_update_cycle[NUM_CHANNELS];

  // Alignments, each due in the cycle after its rate update
  bit align_due;
  ch_upd_t align_expected;
  longint align_rates_checked;

  // Event log of one channel (+trace=N)
  int trace;
  logic [31:0] traced_stat;
  logic traced_carrier_lock;
  logic traced_code_lock;

  // What the tests inspect
  LoopOutcome committed[$];
  data_bit_t popped[$];
  longint last_pop_cycle[NUM_CHANNELS];
  int last_latency[NUM_CHANNELS];
  longint pending_since[NUM_CHANNELS];
  longint max_pending_to_commit;

  function new(virtual loop_if vif);
    int plusarg_seed;
    this.vif = vif;
    if (!$value$plusargs("seed=%d", plusarg_seed)) plusarg_seed = 1;
    reseed(plusarg_seed);
    stat_enable = 1;
    model = new();
    cfg = '0;
    errors = 0;
    first_error = "";
    warp = 1;
    warp_limit = 64'h7FFF_FFFF_FFFF_FFFF;
    pop_policy = 1;
    held_channel = -1;
    if (!$value$plusargs("trace=%d", trace)) trace = -1;
    if (!$value$plusargs("reports=%d", max_reports)) max_reports = 10;
    clear_scoreboard();
  endfunction

  // Restart every random stream from one seed, as +seed does
  function void reseed(int value);
    seed = value;
    rng = new(seed);
    stat_rng = new(64'(seed) * 7919 + 17);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) channels[ch] = new(ch, 64'(seed) * 1000 + ch);
  endfunction

  function void clear_scoreboard();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      inflight[ch].delete();
      last_pop_cycle[ch] = -1;
      pending_since[ch] = -1;
    end
    fifo.delete();
    fifo_pop_last = 0;
    fifo_flush_last = 0;
    corner_dumps = 0;
    last_served = NUM_CHANNELS - 1;
    last_pop_any = -1;
    commits = 0;
    pops = 0;
    overflows_expected = 0;
    overflows_seen = 0;
    max_service = 0;
    max_pending_to_commit = 0;
    ever_lost = '0;
    lock_lost_count = 0;
    idle_pulse = '0;
    init_queue.delete();
    flush_request = 0;
    stat_asked = '0;
    stat_expected = '0;
    stat_forced = 0;
    stat_reads = 0;
    stat_reads_in_service = 0;
    stat_reads_after_update = 0;
    foreach (last_update_cycle[ch]) last_update_cycle[ch] = -1;
    align_due = 0;
    align_rates_checked = 0;
  endfunction

  function void error(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= max_reports) $display("  error at cycle %0d, sample %0d: %s", cycle, sample, text);
  endfunction

  // Profile gains from loop bandwidths
  static function loop_coef_t coef(real gain);
    loop_coef_t value;
    int shift;
    shift = 31;
    while (shift > 0 && gain * (2.0 ** shift) > 65535.0) shift--;
    value.shift = COEF_SHIFT_W'(shift);
    value.mant = COEF_MANT_W'(longint'(gain * (2.0 ** shift)));
    return value;
  endfunction

  static function loop_profile_t make_profile(int dump_ms, int pll_order, real pll_hz,
                                              int fll_order, real fll_hz, int dll_order,
                                              real dll_hz);
    loop_profile_t prof;
    real omega;
    real phase_unit;
    real freq_unit;
    prof = '0;
    prof.dump_ms = DUMP_MS_W'(dump_ms);
    prof.pll_order = ORDER_W'(pll_order);
    prof.fll_order = ORDER_W'(fll_order);
    prof.dll_order = ORDER_W'(dll_order);

    // Carrier steps per unit of ep (2^-16 cycle), per ms for the integrators
    phase_unit = 65536.0 / SAMPLE_RATE;
    if (pll_order == 3) begin
      omega = pll_hz / 0.7845;
      prof.pll_c0 = coef(2.4 * omega * phase_unit);
      prof.pll_c1 = coef(1.1 * omega * omega * 1.0e-3 * phase_unit);
      prof.pll_c2 = coef(omega * omega * omega * 1.0e-6 * phase_unit);
    end else if (pll_order == 2) begin
      omega = pll_hz / 0.53;
      prof.pll_c0 = coef(1.414 * omega * phase_unit);
      prof.pll_c1 = coef(omega * omega * 1.0e-3 * phase_unit);
    end else begin
      prof.pll_c0 = coef(4.0 * pll_hz * phase_unit);
    end

    // ef is about 2^15 pi 1e-3 per Hz of frequency error
    freq_unit = 4294967296.0 / SAMPLE_RATE / (32768.0 * 3.14159265358979 * 1.0e-3);
    prof.fll_c1 = coef(4.0 * fll_hz * 1.0e-3 * freq_unit);
    prof.fll_c2 = coef(fll_hz * fll_hz * 1.0e-6 * freq_unit);

    // Code steps per unit of ec (2^-15 chip)
    prof.dll_c0 = coef(4.0 * dll_hz * 131072.0 / SAMPLE_RATE);
    prof.dll_c1 = coef(dll_hz * dll_hz * 1.0e-3 * 131072.0 / SAMPLE_RATE);
    return prof;
  endfunction

  function void set_profile_lengths();
    for (int ch = 0; ch < NUM_CHANNELS; ch++)
      for (int p = 0; p < NUM_PROFILES; p++) channels[ch].dump_ms[p] = int'(cfg.profile[p].dump_ms);
  endfunction

  // Start channel ch on signal at the next sample, with the loop's starting rates
  function void start_channel(int ch, LoopSignal signal, spacing_e spacing,
                              logic [PROFILE_W-1:0] profile, real carrier_error_hz,
                              real code_error_chips);
    longint unsigned code_phase;
    longint unsigned code_step;
    int carrier_step;
    int unsigned carrier_fraction;
    real chips;
    loop_init_t init;

    code_phase = 64'(rng.next64() & 64'hFFFF_FFFF);
    chips = real'(code_phase) / 4294967296.0;
    signal.start_index = sample + 1;
    signal.start_chips = chips + code_error_chips;
    carrier_step = int'(longint'((signal.carrier_rate + carrier_error_hz / SAMPLE_RATE) *
                                 4294967296.0));
    code_step = 64'(268435456 + LoopModel::aid(longint'(carrier_step)));
    carrier_fraction = 32'(longint'($floor((signal.start_cycles -
                                             $floor(signal.start_cycles)) * 4294967296.0)));
    set_profile_lengths();
    channels[ch].start(sample + 1, signal, code_phase, code_step, carrier_step, carrier_fraction,
                       spacing, profile);

    init.channel = channel_t'(ch);
    init.tag = channels[ch].tag;
    init.carrier_step = NCO_W'(carrier_step);
    init.code_step = NCO_W'(code_step);
    init_queue.push_back(init);
  endfunction

  function void stop_channel(int ch);
    channels[ch].go_idle();
    idle_pulse[ch] = 1'b1;
  endfunction

  // Drive the inputs of the coming cycle
  function void drive();
    longint target;
    int overruns;
    bit busy;
    logic [NUM_CHANNELS-1:0] track;

    // Skip idle stretches when nothing is pending or in service
    busy = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++)
      if (channels[ch].mailbox_pending || inflight[ch].size() > 0) busy = 1;
    if (warp && !busy && !in_reset && init_queue.size() == 0 && idle_pulse == '0 &&
        cycle - last_activity >= QUIET_CYCLES) begin
      target = warp_limit;
      for (int ch = 0; ch < NUM_CHANNELS; ch++)
        if (channels[ch].running && channels[ch].event_index + 1 < target)
          target = channels[ch].event_index + 1;
      if (target > sample + 1 && target != 64'h7FFF_FFFF_FFFF_FFFF) begin
        sample = target - 1;
        frame_phase = FRAME_CYCLES - 1;
      end
    end

    // Advance the sample frame
    frame_phase++;
    if (frame_phase >= FRAME_CYCLES) begin
      frame_phase = 0;
      sample++;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (sample > channels[ch].event_index) begin
          overruns = channels[ch].mailbox_overruns;
          channels[ch].advance_to(sample);
          if (channels[ch].mailbox_overruns != overruns)
            error($sformatf("channel %0d dumped into its pending mailbox (dump of sample %0d)", ch,
                            channels[ch].mailbox.sample_index));
        end
        if (channels[ch].mailbox_pending && pending_since[ch] < 0) pending_since[ch] = cycle;
        if (corner_percent > 0 && corner_serial[ch] != channels[ch].mailbox_serial) begin
          corner_serial[ch] = channels[ch].mailbox_serial;
          if (rng.below(100) < corner_percent) corner_dump(channels[ch].mailbox);
        end
        if (held_channel == ch && held_serial != channels[ch].mailbox_serial &&
            channels[ch].mailbox_pending) begin
          held_serial = channels[ch].mailbox_serial;
          hold_prompt(channels[ch].mailbox);
        end
      end
    end

    if (vif.rst_n !== !in_reset) vif.rst_n = !in_reset;
    if (vif.cfg !== cfg) vif.cfg = cfg;

    // Write only what changed, because every interface write wakes the design
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ch_status_t status;
      if (driven_serial[ch] != channels[ch].mailbox_serial || cycle == 0) begin
        vif.mbox_table[ch] = channels[ch].mailbox;
        driven_serial[ch] = channels[ch].mailbox_serial;
      end
      track[ch] = channels[ch].mailbox_pending && channels[ch].mailbox.mode == MODE_TRACK;
      status = channels[ch].status();
      if (status !== driven_status[ch] || cycle == 0) begin
        vif.ch_status[ch] = status;
        driven_status[ch] = status;
      end
    end
    if (track !== vif.mbox_track) vif.mbox_track = track;
    vif.went_idle = idle_pulse;
    if (init_queue.size() > 0 && !in_reset) begin
      vif.init_valid = 1'b1;
      vif.init = init_queue[0];
    end else if (in_reset && reset_init_valid) begin
      vif.init_valid = 1'b1;
      vif.init = reset_init;
    end else begin
      vif.init_valid = 1'b0;
      vif.init = '0;
    end
    vif.stat_req = '0;
    if (stat_forced) begin
      vif.stat_req = stat_force;
      stat_forced = 0;
    end else if (stat_enable && stat_rng.below(2) == 0) begin
      vif.stat_req.valid = 1'b1;
      vif.stat_req.channel = stat_rng.below(2) == 0 ? channel_t'(last_served) :
          channel_t'(stat_rng.below(NUM_CHANNELS));
      vif.stat_req.item = loop_stat_item_e'(stat_rng.below(8));
    end
    case (pop_policy)
      0: vif.bit_pop = 1'b0;
      1: vif.bit_pop = 1'b1;
      default: vif.bit_pop = rng.below(4) == 0;
    endcase
    vif.bit_flush = flush_request;
  endfunction

  // A channel between the last one served and ch that waited through the whole previous service
  // should have been taken first
  function void check_order(int ch);
    int other;
    other = (last_served + 1) % NUM_CHANNELS;
    while (other != ch) begin
      if (channels[other].mailbox_pending && pending_since[other] >= 0 &&
          pending_since[other] < last_pop_any) begin
        error($sformatf("channel %0d served before channel %0d, pending since cycle %0d", ch,
                        other, pending_since[other]));
      end
      other = (other + 1) % NUM_CHANNELS;
    end
  endfunction

  // Replace the sums of a dump by edge values of the arithmetic
  function void corner_dump(ref dump_t entry);
    logic signed [ACC_W-1:0] most;
    logic signed [ACC_W-1:0] least;
    most = {1'b0, {(ACC_W - 1) {1'b1}}};
    least = {1'b1, {(ACC_W - 1) {1'b0}}};
    corner_dumps++;
    case (rng.below(8))
      0: {entry.ie, entry.qe, entry.ip, entry.qp, entry.il, entry.ql} = '0;
      1: {entry.ie, entry.qe, entry.ip, entry.qp, entry.il, entry.ql} = {6{least}};
      2: begin
        entry.ip = most;
        entry.qp = least;
        entry.ie = '0;
        entry.qe = '0;
        entry.il = most;
        entry.ql = most;
      end
      3: begin
        entry.il = entry.ie;
        entry.ql = entry.qe;
      end
      4: {entry.ie, entry.qe, entry.ip, entry.qp, entry.il, entry.ql} =
          {rng.next64(), rng.next64(), rng.next64()};
      5: entry.spacing = spacing_e'(2'd3);
      6: begin
        entry.ip = -ACC_W'(rng.below(4));
        entry.qp = '0;
      end
      default: begin
        entry.ip = '0;
        entry.qp = ACC_W'(rng.below(1000));
      end
    endcase
  endfunction

  localparam real HELD_AMPLITUDE = 20000.0;

  function void hold_prompt(ref dump_t entry);
    real angle;
    angle = held_dumps % 2 == 0 ? held_angle : -held_angle;
    entry.ip = ACC_W'(longint'(HELD_AMPLITUDE * $cos(angle)));
    entry.qp = ACC_W'(longint'(HELD_AMPLITUDE * $sin(angle)));
    held_dumps++;
  endfunction

  function string update_text(ch_upd_t update);
    return $sformatf("kind %0d ch %0d tag %0d apply %0d code %0d carrier %0d offset %0d",
                     update.kind, update.channel, update.tag, update.apply_index,
                     update.code_step, $signed(update.carrier_step), update.ms_offset);
  endfunction

  // Check the outputs of this cycle. A commit is seen in the cycle of its update, together with
  // the state, flags and FIFO entry it wrote at the edge that opened the cycle. An idle pulse in
  // that cycle comes after the commit and clears the state at the next edge.
  function void observe();
    logic [NUM_CHANNELS-1:0] lost_expected;
    bit push;
    data_bit_t pushed;
    bit full;
    int ch;
    LoopOutcome outcome;

    if (trace >= 0) trace_cycle();
    if (in_reset) begin
      if (vif.upd_valid) error("update sent during reset");
      if (vif.mbox_pop) error("mailbox pop during reset");
      fifo_pop_last = 0;
      fifo_flush_last = 0;
      return;
    end

    // Mailbox capture
    sel_changed = vif.mbox_sel !== sel_last;
    if (vif.mbox_pop) begin
      ch = int'(vif.mbox_sel);
      if (!vif.mbox_track[ch]) begin
        error($sformatf("pop of channel %0d with no pending dump", ch));
      end else begin
        if (inflight[ch].size() > 0) error($sformatf("second dump of channel %0d in service", ch));
        check_order(ch);
        outcome = model.serve(vif.mbox_table[ch], ch, cfg);
        outcome.pop_cycle = cycle;
        inflight[ch].push_back(outcome);
        channels[ch].mailbox_pending = 0;
        last_pop_cycle[ch] = cycle;
        last_served = ch;
        last_pop_any = cycle;
        pops++;
      end
      if (vif.mbox_sel !== sel_last)
        error($sformatf("pop of channel %0d in the cycle its select appeared", ch));
      last_activity = cycle;
    end
    sel_last = vif.mbox_sel;

    // Commit of a served dump, whose alignment follows in the next cycle
    lost_expected = '0;
    push = 0;
    if (align_due) begin
      align_due = 0;
      if (!vif.upd_valid) begin
        error($sformatf("no alignment after the rate update, model %s",
                        update_text(align_expected)));
      end else begin
        if (vif.upd !== align_expected)
          error($sformatf("alignment %s, model %s", update_text(vif.upd),
                          update_text(align_expected)));
        channels[int'(vif.upd.channel)].take_update(vif.upd, sample);
      end
    end else if (vif.upd_valid) begin
      ch = int'(vif.upd.channel);
      last_activity = cycle;
      if (inflight[ch].size() == 0) begin
        error($sformatf("update with no dump in service: %s", update_text(vif.upd)));
      end else begin
        outcome = inflight[ch].pop_front();
        if (vif.upd !== outcome.update)
          error($sformatf("update %s, model %s (ep %0d ec %0d ef %0d)", update_text(vif.upd),
                          update_text(outcome.update), outcome.ep, outcome.ec, outcome.ef));
        else if (outcome.align)
          align_rates_checked++;
        if (cycle - outcome.pop_cycle > SERVICE_CYCLES)
          error($sformatf("channel %0d served in %0d cycles", ch, cycle - outcome.pop_cycle));
        if (cycle - outcome.pop_cycle > max_service) max_service = cycle - outcome.pop_cycle;
        if (pending_since[ch] >= 0 && cycle - pending_since[ch] > max_pending_to_commit)
          max_pending_to_commit = cycle - pending_since[ch];
        pending_since[ch] = -1;
        model.commit(outcome);
        committed.push_back(outcome);
        commits++;
        last_latency[ch] = int'(cycle - outcome.pop_cycle);
        lost_expected[ch] = outcome.lock_lost;
        push = outcome.push;
        pushed = outcome.data;
        channels[ch].take_update(vif.upd, sample);
        last_update_cycle[ch] = cycle;
        align_due = outcome.align;
        align_expected = outcome.align_update;
      end
    end

    // Service bound for dumps still waiting
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (inflight[c].size() > 0 && cycle - inflight[c][0].pop_cycle == SERVICE_CYCLES + 1)
        error($sformatf("channel %0d dump not finished %0d cycles after its pop", c,
                        SERVICE_CYCLES));

    // FIFO edge: the pop and flush of the last cycle meet this push
    if (fifo_flush_last) begin
      fifo.delete();
      if (push) begin
        fifo.push_back(pushed);
        flush_pushes++;
      end
    end else begin
      full = fifo.size() == mrl_loop_pkg::BIT_FIFO_DEPTH;
      if (push && full) overflows_expected++;
      if (fifo_pop_last && fifo.size() > 0) popped.push_back(fifo.pop_front());
      if (push && !full) fifo.push_back(pushed);
    end
    if (vif.bit_overflow) overflows_seen++;
    if (overflows_seen > overflows_expected)
      error($sformatf("%0d overflow pulses for %0d dropped bits", overflows_seen,
                      overflows_expected));

    // Flags, status and FIFO outputs
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (vif.carrier_lock[c] !== model.states[c].carrier_lock)
        error($sformatf("channel %0d carrier lock %b, model %b", c, vif.carrier_lock[c],
                        model.states[c].carrier_lock));
      if (vif.code_lock[c] !== model.states[c].code_lock)
        error($sformatf("channel %0d code lock %b, model %b", c, vif.code_lock[c],
                        model.states[c].code_lock));
    end
    if (vif.lock_lost !== lost_expected)
      error($sformatf("lock lost %h, model %h", vif.lock_lost, lost_expected));
    ever_lost |= vif.lock_lost;
    if (vif.lock_lost != '0) lock_lost_count++;
    if (vif.stat !== stat_expected)
      error($sformatf("status item %0d of channel %0d is %h, model %h", stat_asked.item,
                      stat_asked.channel, vif.stat, stat_expected));
    if (vif.stat_req.valid) begin
      stat_asked = vif.stat_req;
      stat_expected = model.status(int'(vif.stat_req.channel), int'(vif.stat_req.item));
      stat_reads++;
      if (inflight[int'(vif.stat_req.channel)].size() > 0) stat_reads_in_service++;

      // Count reads that can meet the write-back, which follows the update by 14 words
      if (last_update_cycle[int'(vif.stat_req.channel)] >= 0 &&
          cycle - last_update_cycle[int'(vif.stat_req.channel)] <= 16)
        stat_reads_after_update++;
    end
    if (vif.bit_valid !== (fifo.size() > 0))
      error($sformatf("bit valid %b with %0d bits in the model", vif.bit_valid, fifo.size()));
    if (fifo.size() > 0 && vif.bit_entry !== fifo[0])
      error($sformatf("oldest bit ch %0d sign %0d end %0d, model ch %0d sign %0d end %0d",
                      vif.bit_entry.channel, vif.bit_entry.sign, vif.bit_entry.end_index,
                      fifo[0].channel, fifo[0].sign, fifo[0].end_index));
    if (vif.bit_level !== 8'(fifo.size()))
      error($sformatf("bit level %0d, model %0d", vif.bit_level, fifo.size()));
    fifo_pop_last = vif.bit_pop;
    fifo_flush_last = vif.bit_flush;
    flush_request = 0;

    // Starting rates, then idle, which wins over an init in the same cycle
    if (vif.init_valid) begin
      model.take_init(vif.init);
      void'(init_queue.pop_front());
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (idle_pulse[c]) begin
        model.clear(c);
        inflight[c].delete();
        pending_since[c] = -1;
      end
    end
    idle_pulse = '0;
  endfunction

  function void trace_cycle();
    if (vif.mbox_pop && int'(vif.mbox_sel) == trace)
      $display("  trace %0d: pop, dump sample %0d tag %0d length %0d", cycle,
               vif.mbox_table[trace].sample_index, vif.mbox_table[trace].tag,
               vif.mbox_table[trace].length_ms);
    if (vif.upd_valid && int'(vif.upd.channel) == trace)
      $display("  trace %0d: update %s", cycle, update_text(vif.upd));
    if (vif.went_idle[trace]) $display("  trace %0d: went idle", cycle);
    if (vif.init_valid && int'(vif.init.channel) == trace)
      $display("  trace %0d: init tag %0d", cycle, vif.init.tag);
    if (vif.carrier_lock[trace] !== traced_carrier_lock || vif.code_lock[trace] !== traced_code_lock)
      $display("  trace %0d: locks carrier %b code %b, model %b %b", cycle, vif.carrier_lock[trace],
               vif.code_lock[trace], model.states[trace].carrier_lock,
               model.states[trace].code_lock);
    traced_carrier_lock = vif.carrier_lock[trace];
    traced_code_lock = vif.code_lock[trace];
    if (vif.stat_req.valid && int'(vif.stat_req.channel) == trace)
      $display("  trace %0d: status item %0d requested", cycle, vif.stat_req.item);
    if (int'(stat_asked.channel) == trace && vif.stat !== traced_stat) begin
      $display("  trace %0d: status %h", cycle, vif.stat);
      traced_stat = vif.stat;
    end
  endfunction

  task tick();
    @(negedge vif.clk);
    drive();
    #1;
    observe();
    cycle++;
  endtask

  task run_cycles(longint count);
    repeat (count) tick();
  endtask

  task run_to_sample(longint target);
    warp_limit = target;
    while (sample < target) tick();
    warp_limit = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  // Reset the engine and the correlator model, as a reset of the whole block does
  task reset(int hold);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (channels[ch].running) channels[ch].go_idle();
      channels[ch].dumps.delete();
      channels[ch].truths.delete();
      channels[ch].clear_counts();
    end
    in_reset = 1;
    run_cycles(hold);
    in_reset = 0;
    model = new();
    clear_scoreboard();
    committed.delete();
    popped.delete();
    errors = 0;
    first_error = "";
  endtask

  function int inflight_count();
    int total;
    total = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) total += inflight[ch].size();
    return total;
  endfunction

  // Finish a test: drain the engine and report
  task finish(string name, bit passed, string reason);
    for (int i = 0; i < 2 * SERVICE_CYCLES; i++) begin
      bit busy;
      busy = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) if (inflight[ch].size() > 0) busy = 1;
      if (!busy) break;
      tick();
    end
    if (overflows_seen != overflows_expected)
      error($sformatf("%0d overflow pulses for %0d dropped bits", overflows_seen,
                      overflows_expected));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (channels[ch].late_updates > 0)
        error($sformatf("channel %0d got %0d updates after their apply index", ch,
                        channels[ch].late_updates));
    end
    if (errors > 0) $display("FAIL loop.%s: %0d scoreboard errors, first: %s", name, errors,
                             first_error);
    else if (!passed) $display("FAIL loop.%s: %s", name, reason);
    else $display("PASS loop.%s", name);
  endtask

  function int late_updates();
    int total;
    total = 0;
    foreach (channels[ch]) total += channels[ch].late_updates;
    return total;
  endfunction

  `include "loop_tests.svh"
endclass
