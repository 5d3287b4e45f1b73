// Front end and channel reference model

package mrl_model_pkg;
  import mrl_pkg::*;
  import mrl_signal_pkg::*;

  localparam bit [31:0] HALF_STEP = 32'h0800_0000;

  // Front end sample path
  class mrl_fe_model;
    sample_format_e format;
    bit [NCO_W-1:0] if_step;
    bit [NCO_W-1:0] phase;

    function new();
      reset();
    endfunction

    function void reset();
      format = FORMAT_REAL;
      if_step = 0;
      phase = 0;
    endfunction

    static function int saturate(int value, int limit);
      if (value > limit) return limit;
      if (value < -limit) return -limit;
      return value;
    endfunction

    // Mix one accepted sample and step the IF NCO
    function bb_sample_t mix(bit [RAW_W-1:0] raw_i, bit [RAW_W-1:0] raw_q);
      int xi, xq, c, s, yi, yq;
      bit [2:0] k;
      bb_sample_t bb;
      xi = int'(decode_sign_magnitude(raw_i));
      xq = (format == FORMAT_COMPLEX) ? int'(decode_sign_magnitude(raw_q)) : 0;
      k = phase[31:29];
      c = int'(lo_cos(k));
      s = int'(lo_sin(k));
      yi = saturate(xi * c + xq * s, 7);
      yq = saturate(xq * c - xi * s, 7);
      bb.i = 4'(yi);
      bb.q = 4'(yq);
      phase = phase + if_step;
      return bb;
    endfunction
  endclass

  // Code and carrier state latched at an epoch
  typedef struct packed {
    ch_mode_e mode;
    run_tag_t tag;
    bit bit_synced;
    bit [MS_IN_BIT_W-1:0] ms_in_bit;
    bit [BIT_COUNT_W-1:0] bit_count;
    bit [CHIP_W-1:0] chip;
    bit [NCO_W-1:0] code_phase;
    bit [CARRIER_CYCLE_W-1:0] carrier_cycles;
    bit [NCO_W-1:0] carrier_phase;
  } meas_t;

  typedef meas_t [NUM_CHANNELS-1:0] record_t;

  // Channel command as the model sees it
  typedef struct {
    ch_cmd_op_e op;
    ch_mode_e mode;
    bit [G2_SEED_W-1:0] g2_seed;
    bit [63:0] start_index;
    bit [NCO_W-1:0] code_phase;
    bit [NCO_W-1:0] code_step;
    bit [NCO_W-1:0] carrier_step;
    bit [NCO_W-1:0] carrier_phase;
    spacing_e spacing;
    bit [PROFILE_W-1:0] profile;
  } command_t;

  class mrl_channel_model;
    int id;
    ch_mode_e mode;
    ch_mode_e armed_mode;
    bit armed;
    run_tag_t tag;
    bit [63:0] start_index;
    mrl_ca_code code;

    bit [CHIP_W-1:0] chip;
    bit [NCO_W-1:0] code_fraction;
    bit [NCO_W-1:0] code_step;
    bit [63:0] carrier;
    bit [NCO_W-1:0] carrier_step;
    bit [MS_IN_BIT_W-1:0] ms_in_bit;
    bit [BIT_COUNT_W-1:0] bit_count;
    bit bit_synced;
    spacing_e spacing;
    spacing_e pending_spacing;
    bit spacing_pending;
    bit [PROFILE_W-1:0] profile;
    bit [PROFILE_W-1:0] pending_profile;
    bit profile_pending;
    bit [ACC_W-1:0] sums[6];
    bit [MS_IN_BIT_W-1:0] dump_ms_in_bit;
    bit [BIT_COUNT_W-1:0] dump_bit_count;
    int length_ms;

    bit rate_pending;
    ch_upd_t rate_update;
    bit align_pending;
    ch_upd_t align_update;

    // Counters the tests read back
    int late_starts;
    int idles;
    bit visited;
    longint samples_processed;

    function new(int channel_id);
      id = channel_id;
      reset();
    endfunction

    function void reset();
      mode = MODE_IDLE;
      armed = 0;
      tag = 0;
      start_index = 0;
      code = null;
      clear_numbers();
      spacing = SPACING_HALF;
      pending_spacing = SPACING_HALF;
      spacing_pending = 0;
      profile = 0;
      pending_profile = 0;
      profile_pending = 0;
      rate_pending = 0;
      align_pending = 0;
      late_starts = 0;
      idles = 0;
      samples_processed = 0;
    endfunction

    function void clear_numbers();
      chip = 0;
      code_fraction = 0;
      code_step = 0;
      carrier = 0;
      carrier_step = 0;
      ms_in_bit = 0;
      bit_count = 0;
      bit_synced = 0;
      foreach (sums[k]) sums[k] = 0;
      dump_ms_in_bit = 0;
      dump_bit_count = 0;
      length_ms = 0;
    endfunction

    function bit running();
      return mode != MODE_IDLE;
    endfunction

    // Apply a command before sample apply_index is processed
    function void apply_command(command_t command, bit [63:0] apply_index);
      case (command.op)
        CMD_IDLE: begin
          mode = MODE_IDLE;
          armed = 0;
          tag = tag + 1;
          rate_pending = 0;
          align_pending = 0;
          idles++;
        end
        CMD_START: begin
          if (mode != MODE_IDLE || armed) return;
          tag = tag + 1;
          if (command.start_index < apply_index) begin
            tag = tag + 1;
            late_starts++;
            return;
          end
          armed = 1;
          armed_mode = command.mode;
          start_index = command.start_index;
          code = new(command.g2_seed);
          clear_numbers();
          code_fraction = command.code_phase;
          code_step = command.code_step;
          carrier_step = command.carrier_step;
          carrier = {32'h0, command.carrier_phase};
          spacing = command.spacing;
          spacing_pending = 0;
          profile = command.profile;
          profile_pending = 0;
        end
        CMD_RATES: begin
          if (mode == MODE_IDLE && !armed) return;
          code_step = command.code_step;
          carrier_step = command.carrier_step;
        end
        CMD_PROFILE: begin
          if (mode == MODE_IDLE && !armed) return;
          if (bit_synced) begin
            pending_profile = command.profile;
            profile_pending = 1;
          end else begin
            profile = command.profile;
            profile_pending = 0;
          end
        end
        CMD_SPACING: begin
          if (mode == MODE_IDLE && !armed) return;
          pending_spacing = command.spacing;
          spacing_pending = 1;
        end
        default: ;
      endcase
    endfunction

    // Accept a scheduled update into its slot, or drop it
    function bit offer_update(ch_upd_t value);
      if (!running() || value.tag != tag) return 0;
      if (value.kind == UPD_ALIGN) begin
        align_update = value;
        align_pending = 1;
      end else begin
        rate_update = value;
        rate_pending = 1;
      end
      return 1;
    endfunction

    // Dump length of a profile, where values other than 2, 4, 5, 10 and 20 act as 1
    static function int dump_length(int value);
      return (value inside {2, 4, 5, 10, 20}) ? value : 1;
    endfunction

    // Replica value -64..64 for one offset from the prompt phase
    function int replica(bit [NCO_W-1:0] offset, bit negative);
      longint position;
      int replica_chip, next_chip, weight;
      bit [NCO_W-1:0] fraction;
      bit [32:0] reach;
      position = longint'({22'h0, chip, code_fraction}) + (negative ? -longint'({32'h0, offset}) :
                                                                       longint'({32'h0, offset}));
      position = position % (longint'(CODE_LENGTH) << 32);
      if (position < 0) position += longint'(CODE_LENGTH) << 32;
      replica_chip = int'(position >> 32);
      fraction = position[31:0];
      reach = {1'b0, fraction} + {1'b0, code_step};
      if (!reach[32]) return REPLICA_SCALE * code.chip_value[replica_chip];
      weight = int'(reach[31:0] >> REPLICA_FRAC_SHIFT);
      if (weight > REPLICA_SCALE) weight = REPLICA_SCALE;
      next_chip = (replica_chip == CODE_LENGTH - 1) ? 0 : replica_chip + 1;
      return code.chip_value[replica_chip] * (REPLICA_SCALE - weight) + code.chip_value[next_chip] * weight;
    endfunction

    // Process sample n and return 1 when a dump ends with it
    function bit process(bit [63:0] n, int bi, int bq, int dump_lengths[NUM_PROFILES], output dump_t dump);
      bit [2:0] k;
      int c, s, wi, wq, early, prompt, late, length_k;
      bit [NCO_W-1:0] half;
      bit [32:0] sum;
      bit ms_boundary, dump_now, bit_edge, synced_before, aligned;

      dump = '0;
      visited = 0;
      if (armed && n == start_index) begin
        armed = 0;
        mode = armed_mode;
      end
      if (!running()) return 0;
      visited = 1;
      samples_processed++;

      // Apply rate and track updates due at this sample
      if (rate_pending && rate_update.apply_index == n) begin
        code_step = rate_update.code_step;
        carrier_step = rate_update.carrier_step;
        if (rate_update.kind == UPD_TRACK) mode = MODE_TRACK;
        rate_pending = 0;
      end

      // Wipe carrier
      k = carrier[31:29];
      c = int'(lo_cos(k));
      s = int'(lo_sin(k));
      wi = bi * c + bq * s;
      wq = bq * c - bi * s;

      // Form replicas
      half = half_spacing(spacing);
      if (half >= HALF_STEP) early = replica(half - HALF_STEP, 0);
      else early = replica(HALF_STEP - half, 1);
      prompt = replica(HALF_STEP, 1);
      late = replica(half + HALF_STEP, 1);

      // Accumulate
      sums[0] += ACC_W'(wi * early);
      sums[1] += ACC_W'(wq * early);
      sums[2] += ACC_W'(wi * prompt);
      sums[3] += ACC_W'(wq * prompt);
      sums[4] += ACC_W'(wi * late);
      sums[5] += ACC_W'(wq * late);

      // Advance code and carrier
      sum = {1'b0, code_fraction} + {1'b0, code_step};
      code_fraction = sum[31:0];
      ms_boundary = 0;
      if (sum[32]) begin
        if (chip == CODE_LENGTH - 1) begin
          chip = 0;
          ms_boundary = 1;
        end else begin
          chip = chip + 1;
        end
      end
      carrier = carrier + {{32{carrier_step[31]}}, carrier_step};
      if (!ms_boundary) return 0;

      // Step the bit counters at the ms boundary
      length_ms++;
      if (ms_in_bit == MS_PER_BIT - 1) begin
        ms_in_bit = 0;
        bit_count = bit_count + 1;
      end else begin
        ms_in_bit = ms_in_bit + 1;
      end
      synced_before = bit_synced;
      aligned = 0;
      if (align_pending && n >= align_update.apply_index) begin
        ms_in_bit = MS_IN_BIT_W'((int'(ms_in_bit) - int'(align_update.ms_offset) % MS_PER_BIT + MS_PER_BIT) %
                                 MS_PER_BIT);
        bit_synced = 1;
        align_pending = 0;
        aligned = 1;
      end

      // Decide the dump
      bit_edge = ms_in_bit == 0;
      length_k = dump_length(dump_lengths[profile]);
      dump_now = !synced_before || aligned || (int'(ms_in_bit) % length_k == 0);
      if (dump_now) begin
        dump.tag = tag;
        dump.mode = mode;
        dump.profile = profile;
        dump.length_ms = DUMP_MS_W'(length_ms);
        dump.spacing = spacing;
        dump.bit_synced = synced_before;
        dump.ms_in_bit = dump_ms_in_bit;
        dump.bit_count = dump_bit_count;
        dump.sample_index = n;
        dump.ie = sums[0];
        dump.qe = sums[1];
        dump.ip = sums[2];
        dump.qp = sums[3];
        dump.il = sums[4];
        dump.ql = sums[5];
        foreach (sums[j]) sums[j] = 0;
        length_ms = 0;
        dump_ms_in_bit = ms_in_bit;
        dump_bit_count = bit_count;
        if (spacing_pending) begin
          spacing = pending_spacing;
          spacing_pending = 0;
        end
      end
      if (profile_pending && bit_synced && bit_edge) begin
        profile = pending_profile;
        profile_pending = 0;
      end
      return dump_now;
    endfunction

    function meas_t latch();
      meas_t value;
      value = '0;
      value.tag = tag;
      value.mode = MODE_IDLE;
      if (!running()) return value;
      value.mode = mode;
      value.bit_synced = bit_synced;
      value.ms_in_bit = ms_in_bit;
      value.bit_count = bit_count;
      value.chip = chip;
      value.code_phase = code_fraction;
      value.carrier_cycles = carrier[63:32];
      value.carrier_phase = carrier[31:0];
      return value;
    endfunction
  endclass

  // Pending command with its apply sample
  typedef struct {
    int channel;
    command_t command;
    bit [63:0] apply_index;
  } scheduled_command_t;

  typedef struct {
    int channel;
    dump_t dump;
  } channel_dump_t;

  // Sixteen channels behind one sample stream
  class mrl_corr_model;
    mrl_channel_model channels[NUM_CHANNELS];
    scheduled_command_t commands[$];
    int dump_lengths[NUM_PROFILES];
    channel_dump_t dumps[$];
    bit keep_dumps;

    // Running set per sample for the visit check
    bit [NUM_CHANNELS-1:0] running_at[bit [63:0]];

    // Epoch records by sample index
    record_t records[bit [63:0]];
    bit [63:0] epoch_pending[$];

    function new();
      foreach (channels[ch]) channels[ch] = new(ch);
      foreach (dump_lengths[p]) dump_lengths[p] = 1;
      keep_dumps = 0;
    endfunction

    function void reset();
      foreach (channels[ch]) channels[ch].reset();
      commands.delete();
      dumps.delete();
      running_at.delete();
      records.delete();
      epoch_pending.delete();
    endfunction

    function void schedule(int channel, command_t command, bit [63:0] apply_index);
      scheduled_command_t entry;

      // An idle replaces whatever waits in the channel's slot
      if (command.op == CMD_IDLE) begin
        int index;
        index = 0;
        while (index < commands.size()) begin
          if (commands[index].channel == channel) commands.delete(index);
          else index++;
        end
      end
      entry.channel = channel;
      entry.command = command;
      entry.apply_index = apply_index;
      commands.push_back(entry);
    endfunction

    function void request_epoch(bit [63:0] n);
      epoch_pending.push_back(n);
    endfunction

    // Process one baseband sample on every channel
    function void process(bit [63:0] n, bb_sample_t bb);
      bit [NUM_CHANNELS-1:0] mask;
      dump_t dump;
      channel_dump_t entry;
      record_t record_value;
      int index;

      // Apply commands due at this sample, idle last so that it wins
      index = 0;
      while (index < commands.size()) begin
        if (commands[index].apply_index <= n && commands[index].command.op != CMD_IDLE) begin
          channels[commands[index].channel].apply_command(commands[index].command, n);
          commands.delete(index);
        end else begin
          index++;
        end
      end
      index = 0;
      while (index < commands.size()) begin
        if (commands[index].apply_index <= n) begin
          channels[commands[index].channel].apply_command(commands[index].command, n);
          commands.delete(index);
        end else begin
          index++;
        end
      end

      mask = 0;
      foreach (channels[ch]) begin
        if (channels[ch].process(n, int'(bb.i), int'(bb.q), dump_lengths, dump) && keep_dumps) begin
          entry.channel = ch;
          entry.dump = dump;
          dumps.push_back(entry);
        end
        mask[ch] = channels[ch].visited;
      end
      running_at[n] = mask;

      // Latch the epoch after the advance
      if (epoch_pending.size() > 0 && epoch_pending[0] == n) begin
        void'(epoch_pending.pop_front());
        foreach (channels[ch]) record_value[ch] = channels[ch].latch();
        records[n] = record_value;
      end
    endfunction
  endclass

  // Time unit: epoch schedule, 1PPS and event stamps
  typedef enum int {
    EPOCH_NONE,
    EPOCH_TAKEN,
    EPOCH_DROPPED
  } epoch_outcome_e;

  typedef struct {
    longint edge_cycle;
    bit [15:0] residual;
    bit [79:0] target;
  } pps_edge_t;

  typedef struct {
    longint stamp;
    int merged;
  } event_entry_t;

  class mrl_time_model;
    localparam int MIN_SPACING = 32;
    localparam int FIFO_LIMIT = 170;
    localparam int RECORD_WORDS = 86;
    localparam int EVENT_SPACING = 64;

    // Epoch schedule
    bit periodic;
    bit oneshot;
    bit [63:0] period;
    bit [63:0] first;
    bit [63:0] next_periodic;
    bit [63:0] oneshot_index;
    bit have_taken;
    bit [63:0] last_taken;
    int unsigned sequence_count;
    int unsigned dropped;
    int fifo_words;

    // PPS schedule in 2^-16 cycle units
    bit pps_enable;
    bit [79:0] target;
    longint interval;
    longint pps_period;
    longint pps_offset;
    longint pps_width;
    longint pps_guard;
    pps_edge_t edges[$];
    longint pulse_end;
    longint enable_cycle;

    // Event merging
    bit entry_open;
    event_entry_t open_entry;
    event_entry_t event_fifo[$];
    int unsigned events_merged;
    int unsigned events_dropped;

    function new();
      reset();
    endfunction

    function void reset();
      periodic = 0;
      oneshot = 0;
      period = 16368;
      first = 0;
      next_periodic = 0;
      oneshot_index = 0;
      have_taken = 0;
      last_taken = 0;
      sequence_count = 0;
      dropped = 0;
      fifo_words = 0;
      pps_enable = 0;
      target = 0;
      pps_period = 64'h04E0_C780_0000;
      pps_offset = 0;
      interval = 0;
      pps_width = 8184000;
      pps_guard = 81840;
      edges.delete();
      pulse_end = -1;
      enable_cycle = -1;
      entry_open = 0;
      event_fifo.delete();
      events_merged = 0;
      events_dropped = 0;
    endfunction

    // Judge an epoch control write at N(w) and return 1 when refused
    function bit write_epoch_control(bit new_periodic, bit new_oneshot, bit [63:0] n_w);
      if (new_periodic && !periodic && first < n_w) return 1;
      if (new_oneshot && !oneshot && oneshot_index < n_w) return 1;
      if (new_periodic && !periodic) next_periodic = first;
      periodic = new_periodic;
      oneshot = new_oneshot;
      return 0;
    endfunction

    // Judge sample n at its baseband strobe
    function epoch_outcome_e epoch_at(bit [63:0] n);
      bit falls;
      falls = 0;
      if (periodic && n == next_periodic) begin
        falls = 1;
        next_periodic = next_periodic + period;
      end
      if (oneshot && n == oneshot_index) begin
        falls = 1;
        oneshot = 0;
      end
      if (!falls) return EPOCH_NONE;
      sequence_count++;
      if ((have_taken && n - last_taken < MIN_SPACING) || fifo_words > FIFO_LIMIT) begin
        dropped++;
        return EPOCH_DROPPED;
      end
      have_taken = 1;
      last_taken = n;
      fifo_words += RECORD_WORDS;
      return EPOCH_TAKEN;
    endfunction

    static function longint ceil_cycle(bit [79:0] value);
      return longint'((value + 80'hFFFF) >> 16);
    endfunction

    // Judge an enable write in cycle w and return 1 when refused
    function bit write_pps_enable(bit enable, longint start, longint w);
      if (!enable) begin
        pps_enable = 0;
        return 0;
      end
      if (pps_enable) return 0;
      if (!(start > w + pps_guard)) return 1;

      // Keep a new edge clear of a pulse still running from before the disable
      if (pps_level(w) && !(start > pulse_end + pps_guard)) return 1;
      if (pps_period < (pps_width + pps_guard) * 65536) return 1;
      pps_enable = 1;
      enable_cycle = w;
      target = 80'(start) << 16;
      interval = pps_period;
      pps_offset = 0;
      return 0;
    endfunction

    // Judge a period or offset commit in cycle w and return 1 when refused
    function bit commit(bit is_offset, longint value, longint w);
      longint change, new_interval, new_offset, new_period, limit;
      bit [79:0] horizon;
      bit apply;
      limit = (pps_width + pps_guard) * 65536;
      if (is_offset && !pps_enable) return 1;
      change = is_offset ? value : value - pps_period;
      horizon = 80'(w + pps_guard) << 16;
      apply = pps_enable && target > horizon && $signed(81'(target) + 81'(change)) > $signed({1'b0, horizon});
      new_interval = interval;
      new_offset = pps_offset;
      new_period = is_offset ? pps_period : value;
      if (apply) new_interval = interval + change;
      else if (is_offset) new_offset = pps_offset + value;
      if (pps_enable && new_interval < limit) return 1;
      if (new_period + new_offset < limit) return 1;

      // Keep a moved edge clear of a pulse still running from before the disable, as for an enable
      if (apply && held_pulse(w) &&
          !(ceil_cycle(80'($signed(81'(target) + 81'(change)))) > pulse_end + pps_guard))
        return 1;
      if (apply) target = 80'($signed(81'(target) + 81'(change)));
      interval = new_interval;
      pps_offset = new_offset;
      pps_period = new_period;
      return 0;
    endfunction

    // Step cycle c and return 1 when an edge is driven in it
    function bit pps_cycle(longint c);
      pps_edge_t edge_value;
      if (!pps_enable || ceil_cycle(target) != c) return 0;
      edge_value.edge_cycle = c;
      edge_value.target = target;
      edge_value.residual = 16'((80'(c) << 16) - target);
      edges.push_back(edge_value);
      pulse_end = c + pps_width;
      target = 80'($signed(81'(target) + 81'(pps_period) + 81'(pps_offset)));
      interval = pps_period + pps_offset;
      pps_offset = 0;
      return 1;
    endfunction

    function bit pps_level(longint c);
      return pulse_end >= 0 && edges.size() > 0 && c >= edges[$].edge_cycle && c < pulse_end;
    endfunction

    // A pulse high in cycle c that began before the last enable
    function bit held_pulse(longint c);
      return pps_level(c) && edges[$].edge_cycle < enable_cycle;
    endfunction

    // Take an event with stamp s and return 1 when it opens an entry
    function bit event_at(longint s);
      if (entry_open && s < open_entry.stamp + EVENT_SPACING) begin
        if (open_entry.merged < 255) open_entry.merged++;
        events_merged++;
        return 0;
      end
      flush_entry_due(s + 1000);
      entry_open = 1;
      open_entry.stamp = s;
      open_entry.merged = 0;
      return 1;
    endfunction

    // Write the open entry once cycle stamp + 65 has ended
    function void flush_entry_due(longint c);
      if (!entry_open || c <= open_entry.stamp + 65) return;
      entry_open = 0;
      if (event_fifo.size() >= 8) events_dropped++;
      else event_fifo.push_back(open_entry);
    endfunction
  endclass

endpackage
