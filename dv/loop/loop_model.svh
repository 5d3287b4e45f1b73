// Loop engine reference model

typedef struct {
  bit started;
  logic [PROFILE_W-1:0] last_profile;
  int last_length;
  bit prev_valid;
  longint prev_i;
  longint prev_q;
  longint w1;
  longint w2;
  longint v;
  bit init_pending;
  run_tag_t init_tag;
  longint init_carrier;
  longint init_code;
  int lock_count;
  longint lock_acc;
  int cn0_count;
  longint cn0_acc;
  bit carrier_lock;
  bit code_lock;
  int hist[MS_PER_BIT];
  int lead_bin;
  int lead_count;
  int second_count;
  bit align_sent;
  bit bit_open;
  longint bit_acc;
  int bit_ms;
  // status fields
  longint lock_sum;
  longint cn0_sum;
  longint prompt_i;
  longint prompt_q;
  longint carrier_step;
  longint code_step;
} loop_state_t;

// Result of serving one dump
class LoopOutcome;
  int channel;
  dump_t entry;
  loop_state_t state;
  ch_upd_t update;
  bit align;
  ch_upd_t align_update;
  bit push;
  data_bit_t data;
  bit lock_lost;
  bit used_init;
  int init_serial;
  longint pop_cycle;
  // Intermediate values, kept for failure reports
  longint ep;
  longint ec;
  longint ef;
  longint r;
  longint mu;
endclass

class LoopModel;
  typedef logic signed [127:0] wide_t;

  loop_state_t states[NUM_CHANNELS];
  int init_serial[NUM_CHANNELS];
  static int ANGLE_TABLE[16] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                                 163, 81, 41, 20, 10, 5};

  function new();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) clear(ch);
  endfunction

  function void clear(int ch);
    loop_state_t zero;
    zero.started = 0;
    zero.last_profile = '0;
    zero.last_length = 0;
    zero.prev_valid = 0;
    zero.prev_i = 0;
    zero.prev_q = 0;
    zero.w1 = 0;
    zero.w2 = 0;
    zero.v = 0;
    zero.init_pending = 0;
    zero.init_tag = '0;
    zero.init_carrier = 0;
    zero.init_code = 0;
    zero.lock_count = 0;
    zero.lock_acc = 0;
    zero.cn0_count = 0;
    zero.cn0_acc = 0;
    zero.carrier_lock = 0;
    zero.code_lock = 0;
    foreach (zero.hist[k]) zero.hist[k] = 0;
    zero.lead_bin = 0;
    zero.lead_count = 0;
    zero.second_count = 0;
    zero.align_sent = 0;
    zero.bit_open = 0;
    zero.bit_acc = 0;
    zero.bit_ms = 0;
    zero.lock_sum = 0;
    zero.cn0_sum = 0;
    zero.prompt_i = 0;
    zero.prompt_q = 0;
    zero.carrier_step = 0;
    zero.code_step = 0;
    states[ch] = zero;
  endfunction

  function void take_init(loop_init_t init);
    init_serial[init.channel]++;
    states[init.channel].init_pending = 1;
    states[init.channel].init_tag = init.tag;
    states[init.channel].init_carrier = longint'(init.carrier_step);
    states[init.channel].init_code = longint'({32'd0, init.code_step});
  endfunction

  // Arithmetic helpers
  static function longint sgn(longint value);
    return value < 0 ? -1 : 1;
  endfunction

  static function longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  static function longint div_q15(longint a, longint b);
    if (b == 0) return 0;
    return (a << 15) / b;
  endfunction

  static function longint aid(longint carrier);
    return (carrier * 43577) >>> 26;
  endfunction

  // Clamps, counted so that a test can tell it reached them
  static int clamps_64;
  static int clamps_32;

  static function longint sat64(wide_t value);
    if (value > wide_t'(64'sh7FFF_FFFF_FFFF_FFFF)) begin
      clamps_64++;
      return 64'sh7FFF_FFFF_FFFF_FFFF;
    end
    if (value < -wide_t'(64'sh7FFF_FFFF_FFFF_FFFF) - 1) begin
      clamps_64++;
      return 64'sh8000_0000_0000_0000;
    end
    return longint'(value);
  endfunction

  static function longint sat32(longint value);
    if (value > 64'sd2147483647 || value < -64'sd2147483648) clamps_32++;
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  static function longint satu32(longint value);
    if (value > 64'sd4294967295 || value < 0) clamps_32++;
    if (value > 64'sd4294967295) return 64'sd4294967295;
    if (value < 0) return 0;
    return value;
  endfunction

  // Run the 16 vectoring iterations on (|I|, sgn(I) Q)
  static function void cordic(longint in_phase, longint quadrature, output longint magnitude,
                              output longint angle);
    longint x;
    longint y;
    longint z;
    longint x_next;
    x = abs64(in_phase);
    y = sgn(in_phase) * quadrature;
    z = 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + ANGLE_TABLE[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - ANGLE_TABLE[i];
      end
      x = x_next;
    end
    magnitude = x;
    angle = z;
  endfunction

  static function longint spacing_gain(spacing_e spacing);
    case (spacing)
      SPACING_HALF: return DLL_SCALE_HALF;
      SPACING_QUARTER: return DLL_SCALE_QUARTER;
      default: return DLL_SCALE_TENTH;
    endcase
  endfunction

  static function longint prop(loop_coef_t gain, longint error);
    return (longint'({48'd0, gain.mant}) * error) >>> gain.shift;
  endfunction

  static function wide_t inc(loop_coef_t gain, longint error, int length);
    wide_t product;
    product = wide_t'(longint'({48'd0, gain.mant}) * error) * wide_t'(length);
    return product <<< (32 - int'(gain.shift));
  endfunction

  static function bit fits16(longint value);
    return value >= -32768 && value <= 32767;
  endfunction

  // Serve one dump of channel ch against the committed state, without committing
  function LoopOutcome serve(dump_t entry, int ch, loop_cfg_t cfg);
    LoopOutcome out;
    loop_state_t st;
    loop_profile_t prof;
    int length;
    longint ip, qp, ie, qe, il, ql;
    longint mag_p, ang_p, mag_e, ang_e, mag_l, ang_l;
    longint ep, ec, ef, dll_ratio, num, den;
    longint pi_, pq_, i1, q1, i2, q2, p;
    longint cross_product, dot_product, c, f, r, mu, a1, b1, a2, b2, nbp, wbp, diff;
    int shift;
    int window_lock, window_cn0;
    longint carrier, code;
    wide_t kp1, kp2, kf1, kf2, kd1;
    longint kp0, kd0;
    bit old_carrier_lock, old_code_lock;
    bit align_now;
    int bin, count;

    out = new();
    out.channel = ch;
    out.entry = entry;
    st = states[ch];
    prof = cfg.profile[entry.profile];
    length = int'(entry.length_ms);
    ip = longint'(entry.ip);
    qp = longint'(entry.qp);
    ie = longint'(entry.ie);
    qe = longint'(entry.qe);
    il = longint'(entry.il);
    ql = longint'(entry.ql);
    old_carrier_lock = st.carrier_lock;
    old_code_lock = st.code_lock;

    // Use the starting rates of this run
    out.init_serial = init_serial[ch];
    out.used_init = 0;
    if (st.init_pending && st.init_tag == entry.tag) begin
      out.used_init = 1;
      st.w1 = st.init_carrier <<< 32;
      st.w2 = 0;
      st.v = sat64(wide_t'(st.init_code - 64'sd268435456 - aid(st.init_carrier)) <<< 32);
      st.init_pending = 0;
    end

    // Restart the FLL pair and lock windows on a profile or length change
    if (st.started && (entry.profile != st.last_profile || length != st.last_length)) begin
      st.prev_valid = 0;
      st.lock_count = 0;
      st.lock_acc = 0;
      st.cn0_count = 0;
      st.cn0_acc = 0;
    end

    // Discriminators
    cordic(ip, qp, mag_p, ang_p);
    cordic(ie, qe, mag_e, ang_e);
    cordic(il, ql, mag_l, ang_l);
    ep = (ang_p + 8) >>> 4;
    num = mag_e - mag_l;
    den = mag_e + mag_l;
    dll_ratio = sgn(num) * div_q15(abs64(num), den);
    ec = (dll_ratio * spacing_gain(entry.spacing)) >>> 15;

    // Normalize the prompt pair
    pi_ = st.prev_valid ? st.prev_i : 0;
    pq_ = st.prev_valid ? st.prev_q : 0;
    shift = 0;
    while (shift < 16 && !(fits16(ip >>> shift) && fits16(qp >>> shift) &&
                           fits16(pi_ >>> shift) && fits16(pq_ >>> shift)))
      shift++;
    i1 = pi_ >>> shift;
    q1 = pq_ >>> shift;
    i2 = ip >>> shift;
    q2 = qp >>> shift;
    p = i2 * i2 + q2 * q2;

    // Frequency error
    ef = 0;
    mu = 0;
    if (st.prev_valid) begin
      cross_product = i1 * q2 - q1 * i2;
      dot_product = i1 * i2 + q1 * q2;
      c = dot_product >= 0 ? cross_product : -cross_product;
      if (c > p) c = p;
      if (c < -p) c = -p;
      f = sgn(c) * div_q15(abs64(c), p);
      ef = (f * (length == 0 ? 0 : (65536 + length / 2) / length)) >>> 16;

      a1 = abs64(i1);
      b1 = sgn(i1) * q1;
      a2 = abs64(i2);
      b2 = sgn(i2) * q2;
      nbp = (a1 + a2) * (a1 + a2) + (b1 + b2) * (b1 + b2);
      wbp = i1 * i1 + q1 * q1 + i2 * i2 + q2 * q2;
      mu = div_q15(nbp, wbp);
    end
    diff = i2 * i2 - q2 * q2;
    r = sgn(diff) * div_q15(abs64(diff), p);

    // Lock detectors
    window_lock = cfg.lock_window == 0 ? 1 : int'(cfg.lock_window);
    window_cn0 = cfg.cn0_window == 0 ? 1 : int'(cfg.cn0_window);
    st.lock_acc += r;
    st.lock_count++;
    if (st.lock_count >= window_lock) begin
      st.carrier_lock = st.lock_acc >= (st.carrier_lock ? longint'(cfg.lock_lose) :
                                        longint'(cfg.lock_threshold)) * window_lock;
      st.lock_sum = st.lock_acc;
      st.lock_acc = 0;
      st.lock_count = 0;
    end
    if (st.prev_valid) begin
      st.cn0_acc += mu;
      st.cn0_count++;
      if (st.cn0_count >= window_cn0) begin
        st.code_lock = st.cn0_acc >= (st.code_lock ? longint'({48'd0, cfg.cn0_lose}) :
                                      longint'({48'd0, cfg.cn0_threshold})) * window_cn0;
        st.cn0_sum = st.cn0_acc;
        st.cn0_acc = 0;
        st.cn0_count = 0;
      end
    end

    // Loop filters
    kp0 = prop(prof.pll_c0, ep);
    kp1 = prof.pll_order >= 2 ? inc(prof.pll_c1, ep, length) : '0;
    kp2 = prof.pll_order == 3 ? inc(prof.pll_c2, ep, length) : '0;
    kf1 = prof.fll_order >= 1 ? inc(prof.fll_c1, ef, length) : '0;
    kf2 = prof.fll_order == 2 ? inc(prof.fll_c2, ef, length) : '0;
    kd0 = prop(prof.dll_c0, ec);
    kd1 = prof.dll_order == 2 ? inc(prof.dll_c1, ec, length) : '0;
    if (prof.pll_order == 3 || prof.fll_order == 2) st.w2 = sat64(wide_t'(st.w2) + kp2 + kf2);
    else st.w2 = 0;
    st.w1 = sat64(wide_t'(st.w1) + kp1 + kf1 + wide_t'(length) * wide_t'(st.w2));
    carrier = sat32((st.w1 >>> 32) + kp0);
    st.v = sat64(wide_t'(st.v) + kd1);
    code = satu32(64'sd268435456 + aid(carrier) + (st.v >>> 32) + kd0);

    // Bit sync histogram
    align_now = 0;
    if (!entry.bit_synced && length == 1 && st.prev_valid && !st.align_sent) begin
      if (entry.ip[ACC_W-1] != st.prev_i[ACC_W-1]) begin
        bin = int'(entry.ms_in_bit);
        if (bin < MS_PER_BIT && st.hist[bin] < 255) begin
          count = st.hist[bin] + 1;
          st.hist[bin] = count;
          if (bin == st.lead_bin) begin
            st.lead_count = count;
          end else if (count > st.lead_count) begin
            st.second_count = st.lead_count;
            st.lead_bin = bin;
            st.lead_count = count;
          end else if (count > st.second_count) begin
            st.second_count = count;
          end
          if (st.lead_count >= int'(cfg.bitsync_threshold) &&
              st.lead_count - st.second_count >= int'(cfg.bitsync_margin)) begin
            align_now = 1;
            st.align_sent = 1;
          end
        end
      end
    end

    // Data bits
    out.push = 0;
    if (entry.bit_synced) begin
      if (entry.ms_in_bit == 0) begin
        st.bit_open = 1;
        st.bit_acc = ip;
        st.bit_ms = length;
      end else if (st.bit_open) begin
        st.bit_acc = longint'($signed(32'(st.bit_acc + ip)));
        st.bit_ms = (st.bit_ms + length) % 32;
      end
      if (st.bit_open && int'(entry.ms_in_bit) + length == MS_PER_BIT) begin
        if (st.bit_ms == MS_PER_BIT) begin
          out.push = 1;
          out.data.channel = channel_t'(ch);
          out.data.sign = st.bit_acc[31];
          out.data.end_index = entry.sample_index;
        end
        st.bit_open = 0;
      end
    end

    // Rate update of every dump, and the alignment after it
    out.update.kind = UPD_RATES;
    out.update.channel = channel_t'(ch);
    out.update.tag = entry.tag;
    out.update.apply_index = entry.sample_index + UPDATE_DELAY_SAMPLES;
    out.update.code_step = NCO_W'(code);
    out.update.carrier_step = NCO_W'(carrier);
    out.update.ms_offset = '0;
    out.align = align_now;
    out.align_update = out.update;
    out.align_update.kind = UPD_ALIGN;
    out.align_update.ms_offset = MS_IN_BIT_W'(st.lead_bin);

    // End of service
    st.prev_i = ip;
    st.prev_q = qp;
    st.prev_valid = 1;
    st.last_profile = entry.profile;
    st.last_length = length;
    st.started = 1;
    st.prompt_i = ip;
    st.prompt_q = qp;
    st.carrier_step = carrier;
    st.code_step = code;

    out.lock_lost = (old_carrier_lock && !st.carrier_lock) || (old_code_lock && !st.code_lock);
    out.state = st;
    out.ep = ep;
    out.ec = ec;
    out.ef = ef;
    out.r = r;
    out.mu = mu;
    return out;
  endfunction

  // Write the served state, keeping an init that arrived after the capture
  function void commit(LoopOutcome outcome);
    loop_state_t current;
    current = states[outcome.channel];
    states[outcome.channel] = outcome.state;
    if (init_serial[outcome.channel] != outcome.init_serial || !outcome.used_init) begin
      states[outcome.channel].init_pending = current.init_pending;
      states[outcome.channel].init_tag = current.init_tag;
      states[outcome.channel].init_carrier = current.init_carrier;
      states[outcome.channel].init_code = current.init_code;
    end
  endfunction

  // Register value of one status item (offset 4 * item in the channel's window)
  function logic [31:0] status(int ch, int item);
    loop_state_t st;
    st = states[ch];
    case (item)
      0: return {19'd0, 5'(st.lead_bin), 5'd0, st.align_sent, st.code_lock, st.carrier_lock};
      1: return 32'(longint'($signed(25'(st.lock_sum))));
      2: return 32'(25'(st.cn0_sum));
      3: return 32'(st.prompt_i);
      4: return 32'(st.prompt_q);
      5: return 32'(st.carrier_step);
      6: return 32'(st.code_step);
      default: return 32'd0;
    endcase
  endfunction
endclass
