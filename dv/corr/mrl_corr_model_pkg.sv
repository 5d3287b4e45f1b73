// Correlator reference model

package mrl_corr_model_pkg;

  import mrl_pkg::*;

  localparam longint unsigned FRACTION_ONE = 64'h1_0000_0000;
  localparam longint CODE_PERIOD = 1023 * 64'sh1_0000_0000;

  // Seeded xorshift generator
  class corr_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned value = next64();
      return int'((value >> 33) % limit);
    endfunction

    function bit chance(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction

    function logic [31:0] word();
      longint unsigned value = next64();
      return value[63:32];
    endfunction
  endclass

  // C/A code from the G1 and G2 polynomials, G2 loaded with a seed
  // Bit k of the seed is stage k + 1, and stage 10 of each register is the output.
  function automatic void code_from_seed(logic [9:0] seed, ref bit chips[1023]);
    bit g1[1:10];
    bit g2[1:10];
    bit feedback1;
    bit feedback2;
    for (int stage = 1; stage <= 10; stage++) begin
      g1[stage] = 1'b1;
      g2[stage] = seed[stage-1];
    end
    for (int k = 0; k < 1023; k++) begin
      chips[k]  = g1[10] ^ g2[10];
      feedback1 = g1[3] ^ g1[10];
      feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int stage = 10; stage > 1; stage--) begin
        g1[stage] = g1[stage-1];
        g2[stage] = g2[stage-1];
      end
      g1[1] = feedback1;
      g2[1] = feedback2;
    end
  endfunction

  // C/A code by the G2 phase selector taps of the interface specification
  function automatic void code_from_taps(int prn, ref bit chips[1023]);
    int taps[32][2] = '{
        '{2, 6},
        '{3, 7},
        '{4, 8},
        '{5, 9},
        '{1, 9},
        '{2, 10},
        '{1, 8},
        '{2, 9},
        '{3, 10},
        '{2, 3},
        '{3, 4},
        '{5, 6},
        '{6, 7},
        '{7, 8},
        '{8, 9},
        '{9, 10},
        '{1, 4},
        '{2, 5},
        '{3, 6},
        '{4, 7},
        '{5, 8},
        '{6, 9},
        '{1, 3},
        '{4, 6},
        '{5, 7},
        '{6, 8},
        '{7, 9},
        '{8, 10},
        '{1, 6},
        '{2, 7},
        '{3, 8},
        '{4, 9}
    };
    bit g1[1:10];
    bit g2[1:10];
    bit feedback1;
    bit feedback2;
    for (int stage = 1; stage <= 10; stage++) begin
      g1[stage] = 1'b1;
      g2[stage] = 1'b1;
    end
    for (int k = 0; k < 1023; k++) begin
      chips[k]  = g1[10] ^ g2[taps[prn-1][0]] ^ g2[taps[prn-1][1]];
      feedback1 = g1[3] ^ g1[10];
      feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int stage = 10; stage > 1; stage--) begin
        g1[stage] = g1[stage-1];
        g2[stage] = g2[stage-1];
      end
      g1[1] = feedback1;
      g2[1] = feedback2;
    end
  endfunction

  // Local oscillator at (k + 0.5) * 45 degrees, magnitudes 1 and 2
  function automatic int lo_value(int phase, bit sine);
    real angle = (phase + 0.5) * 3.14159265358979 / 4.0;
    real value = sine ? $sin(angle) : $cos(angle);
    int  magnitude = (value > 0.7 || value < -0.7) ? 2 : 1;
    return value < 0 ? -magnitude : magnitude;
  endfunction

  function automatic longint unsigned half_spacing_units(spacing_e spacing);
    case (spacing)
      SPACING_HALF:    return 64'h4000_0000;
      SPACING_QUARTER: return 64'h2000_0000;
      default:         return 64'h0CCC_CCCD;
    endcase
  endfunction

  // One channel of the model
  class corr_channel_model;
    int                     index;
    ch_mode_e               mode;
    bit              [11:0] tag;
    bit                     armed;
    bit                     running;
    longint unsigned        start_index;
    int                     chip;
    longint unsigned        fraction;
    longint unsigned        code_step;
    longint                 carrier;
    longint                 carrier_step;
    int                     ms_in_bit;
    bit              [31:0] bit_count;
    bit                     synced;
    spacing_e               spacing;
    bit                     spacing_pending;
    spacing_e               spacing_next;
    bit              [ 1:0] profile;
    bit                     profile_pending;
    bit              [ 1:0] profile_next;
    int                     dump_ms;
    int                     first_ms;
    bit              [31:0] first_bit;
    int                     sums              [   6];
    bit                     chips             [1023];

    bit                     cmd_valid;
    ch_cmd_t                cmd;
    bit                     rate_valid;
    bit                     rate_track;
    longint unsigned        rate_apply;
    longint unsigned        rate_code_step;
    longint                 rate_carrier_step;
    bit                     align_valid;
    longint unsigned        align_apply;
    int                     align_offset;

    dump_t                  expected          [   $];
    bit                     went_idle;
    bit                     late_start;
    int                     dumps_made;
    int                     updates_taken;
    int                     updates_dropped;
    int                     commands_dropped;
    int                     aligns;
    int                     edge_profiles;
    int                     spacing_changes;
    int                     late_starts;
    int                     track_switches;
    int                     long_dumps;

    int                     lo_cos_table      [   8];
    int                     lo_sin_table      [   8];

    function new(int index);
      this.index = index;
      for (int phase = 0; phase < 8; phase++) begin
        lo_cos_table[phase] = lo_value(phase, 0);
        lo_sin_table[phase] = lo_value(phase, 1);
      end
      reset();
    endfunction

    function void reset();
      mode = MODE_IDLE;
      tag = 0;
      armed = 0;
      running = 0;
      start_index = 0;
      chip = 0;
      fraction = 0;
      code_step = 0;
      carrier = 0;
      carrier_step = 0;
      ms_in_bit = 0;
      bit_count = 0;
      synced = 0;
      spacing = SPACING_HALF;
      spacing_pending = 0;
      spacing_next = SPACING_HALF;
      profile = 0;
      profile_pending = 0;
      profile_next = 0;
      dump_ms = 0;
      first_ms = 0;
      first_bit = 0;
      foreach (sums[i]) sums[i] = 0;
      cmd_valid   = 0;
      rate_valid  = 0;
      align_valid = 0;
      expected.delete();
      went_idle  = 0;
      late_start = 0;
    endfunction

    function int code_value(int k);
      return chips[k] ? -1 : 1;
    endfunction

    // Take a command into the slot, unless it is tagged for another run
    function void command_arrive(ch_cmd_t command);
      if (command.tag_valid && command.tag != tag) begin
        commands_dropped++;
        return;
      end
      if (command.op == CMD_IDLE || !cmd_valid) begin
        cmd_valid = 1;
        cmd = command;
      end
    endfunction

    // Take a scheduled update
    function void update_arrive(ch_upd_t update);
      if (!running || update.tag != tag) begin
        updates_dropped++;
        return;
      end
      updates_taken++;
      if (update.kind == UPD_RATES || update.kind == UPD_TRACK) begin
        rate_valid = 1;
        rate_track = update.kind == UPD_TRACK;
        rate_apply = update.apply_index;
        rate_code_step = update.code_step;
        rate_carrier_step = longint'(update.carrier_step);
      end else if (update.kind == UPD_ALIGN) begin
        align_valid  = 1;
        align_apply  = update.apply_index;
        align_offset = update.ms_offset;
      end
    endfunction

    function void apply_command(longint unsigned index_now);
      case (cmd.op)
        CMD_IDLE: begin
          mode = MODE_IDLE;
          tag++;
          armed = 0;
          running = 0;
          rate_valid = 0;
          align_valid = 0;
          expected.delete();
          went_idle = 1;
        end
        CMD_START: begin
          if (mode == MODE_IDLE && (cmd.mode == MODE_ACQUIRE || cmd.mode == MODE_TRACK)) begin
            tag++;
            mode = cmd.mode;
            armed = 1;
            start_index = cmd.start_index;
            chip = 0;
            fraction = cmd.code_phase;
            code_step = cmd.code_step;
            carrier = longint'({32'd0, cmd.carrier_phase});
            carrier_step = longint'(cmd.carrier_step);
            ms_in_bit = 0;
            bit_count = 0;
            synced = 0;
            spacing = cmd.spacing;
            spacing_pending = 0;
            profile = cmd.profile;
            profile_pending = 0;
            dump_ms = 0;
            first_ms = 0;
            first_bit = 0;
            code_from_seed(cmd.g2_seed, chips);
            if (cmd.start_index < index_now) begin
              tag++;
              mode = MODE_IDLE;
              armed = 0;
              late_start = 1;
              late_starts++;
            end
          end
        end
        CMD_RATES: begin
          if (mode != MODE_IDLE) begin
            code_step = cmd.code_step;
            carrier_step = longint'(cmd.carrier_step);
          end
        end
        CMD_PROFILE: begin
          if (mode != MODE_IDLE) begin
            if (synced) begin
              profile_pending = 1;
              profile_next = cmd.profile;
            end else begin
              profile = cmd.profile;
              profile_pending = 0;
            end
          end
        end
        CMD_SPACING: begin
          if (mode != MODE_IDLE) begin
            spacing_pending = 1;
            spacing_next = cmd.spacing;
          end
        end
        default: ;
      endcase
    endfunction

    // Replica value for an offset in fraction units
    function int replica(longint offset);
      longint position;
      int     chip_at;
      longint fraction_at;
      longint crossing;
      int     weight;
      position = longint'(chip) * longint'(FRACTION_ONE) + longint'(fraction) + offset;
      position = ((position % CODE_PERIOD) + CODE_PERIOD) % CODE_PERIOD;
      chip_at = int'(position >>> 32);
      fraction_at = position & 64'hFFFF_FFFF;
      crossing = fraction_at + longint'(code_step);
      if (crossing >= longint'(FRACTION_ONE)) begin
        weight = int'((crossing - longint'(FRACTION_ONE)) >>> 22);
        if (weight > 64) weight = 64;
        return code_value(chip_at) * (64 - weight) + code_value((chip_at + 1) % 1023) * weight;
      end
      return 64 * code_value(chip_at);
    endfunction

    function int dump_length_rule(int length);
      if (length == 2 || length == 4 || length == 5 || length == 10 || length == 20) return length;
      return 1;
    endfunction

    // Process one running sample
    function void process(longint unsigned index_now, int sample_i, int sample_q,
                          int dump_table[4]);
      int             lo_phase;
      int             lo_c;
      int             lo_s;
      int             wipe_i;
      int             wipe_q;
      longint         half;
      int             replica_e;
      int             replica_p;
      int             replica_l;
      longint         code_sum;
      bit             boundary;
      bit             synced_before;
      bit       [1:0] profile_before;
      spacing_e       spacing_before;
      bit             aligned;
      int             length;
      bit             dump;
      dump_t          entry;

      if (rate_valid && rate_apply == index_now) begin
        code_step = rate_code_step;
        carrier_step = rate_carrier_step;
        if (rate_track && mode != MODE_TRACK) track_switches++;
        if (rate_track) mode = MODE_TRACK;
        rate_valid = 0;
      end

      // Wipe and correlate
      lo_phase = int'((carrier >>> 29) & 7);
      lo_c = lo_cos_table[lo_phase];
      lo_s = lo_sin_table[lo_phase];
      wipe_i = sample_i * lo_c + sample_q * lo_s;
      wipe_q = sample_q * lo_c - sample_i * lo_s;
      half = longint'(half_spacing_units(spacing));
      replica_e = replica(half - 64'sh0800_0000);
      replica_p = replica(-64'sh0800_0000);
      replica_l = replica(-half - 64'sh0800_0000);
      sums[0] += wipe_i * replica_e;
      sums[1] += wipe_q * replica_e;
      sums[2] += wipe_i * replica_p;
      sums[3] += wipe_q * replica_p;
      sums[4] += wipe_i * replica_l;
      sums[5] += wipe_q * replica_l;

      // Advance
      code_sum = longint'(fraction) + longint'(code_step);
      fraction = code_sum & 64'hFFFF_FFFF;
      boundary = 0;
      if (code_sum >= longint'(FRACTION_ONE)) begin
        if (chip == 1022) begin
          chip = 0;
          boundary = 1;
        end else begin
          chip++;
        end
      end
      carrier += carrier_step;

      if (!boundary) return;

      synced_before  = synced;
      profile_before = profile;
      spacing_before = spacing;
      if (ms_in_bit == 19) begin
        ms_in_bit = 0;
        bit_count++;
      end else begin
        ms_in_bit++;
      end
      aligned = align_valid && index_now >= align_apply;
      if (aligned) begin
        ms_in_bit = ((ms_in_bit - (align_offset % 20)) % 20 + 20) % 20;
        synced = 1;
        align_valid = 0;
        aligns++;
      end
      length = dump_ms + 1;
      dump_ms = length;
      dump = !synced_before || aligned ||
          (ms_in_bit % dump_length_rule(dump_table[profile_before])) == 0;
      if (profile_pending && synced && ms_in_bit == 0) begin
        profile = profile_next;
        profile_pending = 0;
        edge_profiles++;
      end
      if (!dump) return;
      if (length > 1) long_dumps++;

      entry.tag = tag;
      entry.mode = mode;
      entry.profile = profile_before;
      entry.length_ms = length[4:0];
      entry.spacing = spacing_before;
      entry.bit_synced = synced_before;
      entry.ms_in_bit = first_ms[4:0];
      entry.bit_count = first_bit;
      entry.sample_index = index_now;
      entry.ie = sums[0];
      entry.qe = sums[1];
      entry.ip = sums[2];
      entry.qp = sums[3];
      entry.il = sums[4];
      entry.ql = sums[5];
      expected.push_back(entry);
      dumps_made++;
      foreach (sums[i]) sums[i] = 0;
      dump_ms   = 0;
      first_ms  = ms_in_bit;
      first_bit = bit_count;
      if (spacing_pending) begin
        spacing = spacing_next;
        spacing_pending = 0;
        spacing_changes++;
      end
    endfunction

    // Frame step: command slot, start, sample
    function void sample (longint unsigned index_now, int sample_i, int sample_q,
                          int dump_table[4]);
      went_idle  = 0;
      late_start = 0;
      if (cmd_valid) begin
        cmd_valid = 0;
        apply_command(index_now);
      end
      if (armed && start_index == index_now) begin
        armed   = 0;
        running = 1;
        foreach (sums[i]) sums[i] = 0;
      end
      if (running) process(index_now, sample_i, sample_q, dump_table);
    endfunction

    function ch_meas_t record(bit code_lock, bit carrier_lock);
      ch_meas_t value = '0;
      value.tag  = tag;
      value.mode = MODE_IDLE;
      if (!running) return value;
      value.mode = mode;
      value.bit_synced = synced;
      value.code_lock = code_lock;
      value.carrier_lock = carrier_lock;
      value.ms_in_bit = ms_in_bit[4:0];
      value.bit_count = bit_count;
      value.chip = chip[9:0];
      value.code_phase = fraction[31:0];
      value.carrier_cycles = carrier[63:32];
      value.carrier_phase = carrier[31:0];
      return value;
    endfunction

    function ch_status_t status();
      ch_status_t value;
      value.mode = mode;
      value.tag = tag;
      value.bit_synced = synced;
      value.profile = profile;
      value.spacing = spacing;
      return value;
    endfunction
  endclass

endpackage
