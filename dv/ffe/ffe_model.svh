// Handover reference model

class FfeRandom;
  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    have_spare = 0;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'd2685821657736338717;
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function real range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  function longint below(longint count);
    return longint'(next() % longint'(count));
  endfunction

  // Draw a unit normal by Box-Muller
  function real gaussian();
    real radius, angle, u1;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 0.0);
    radius = $sqrt(-2.0 * $ln(u1));
    angle = 2.0 * PI * uniform();
    spare = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass

// Outcome of the five sums of one run
typedef struct {
  bit below_threshold;
  logic signed [31:0] carrier_step;
  logic [31:0] code_step;
  longint unsigned power;
  int angle[5];
  int difference[4];
  int corrected[4];
  int median;
  longint weighted;
  longint correction;
  // Phase of the summed products, for comparison with the shipped estimate
  int product_angle;
  longint product_correction;
  logic signed [31:0] product_carrier_step;
} ffe_refine_t;

class FfeModel;
  static const int ATAN_TABLE[16] = '{
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5
  };

  static function longint unsigned isqrt(longint unsigned value);
    longint unsigned root, bit_value;
    root = 0;
    bit_value = 64'd1 << 62;
    while (bit_value > value) bit_value >>= 2;
    while (bit_value != 0) begin
      if (value >= root + bit_value) begin
        value -= root + bit_value;
        root = (root >> 1) + bit_value;
      end else begin
        root >>= 1;
      end
      bit_value >>= 2;
    end
    return root;
  endfunction

  static function longint wrap36(longint value);
    return (value << 28) >>> 28;
  endfunction

  // Vectoring CORDIC angle, 2^-20 cycle, 24-bit signed
  static function int cordic_angle(longint x0, longint y0);
    longint x, y, x_next, y_next;
    int z;
    x = wrap36(x0);
    y = wrap36(y0);
    z = 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z += ATAN_TABLE[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z -= ATAN_TABLE[i];
      end
      x = wrap36(x_next);
      y = wrap36(y_next);
      z = (z << 8) >>> 8;
    end
    return z;
  endfunction

  // Phase of one prompt sum, modulo 2^20
  static function int sum_angle(logic signed [31:0] ip, logic signed [31:0] qp);
    int angle;
    if (ip >= 0) angle = cordic_angle(longint'(ip), longint'(qp));
    else angle = cordic_angle(-longint'(ip), -longint'(qp)) + (1 << 19);
    return angle & 32'h000F_FFFF;
  endfunction

  static function int signed20(int value);
    return (value << 12) >>> 12;
  endfunction

  static function longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  // Prompt component clipped to the range of a 1 ms sum, sign kept
  static function longint clip_prompt(logic signed [31:0] value);
    longint clipped;
    clipped = longint'(value);
    if (clipped > (1 << 25) - 1) clipped = (1 << 25) - 1;
    if (clipped < -((1 << 25) - 1)) clipped = -((1 << 25) - 1);
    return clipped;
  endfunction

  static function logic signed [31:0] clamp_carrier(longint value);
    if (value > 64'sd2147483647) value = 64'sd2147483647;
    if (value < -64'sd2147483648) value = -64'sd2147483648;
    return 32'(value);
  endfunction

  // Weighted phase of the summed products P(k+1) conj(P(k)), each flipped as its phase difference
  static function int product_phase(dump_t sums[5], int corrected[4], int difference[4]);
    const int WEIGHTS[4] = '{2, 3, 3, 2};
    longint i0, q0, i1, q1, re, im, x, y;
    int angle, shift;
    x = 0;
    y = 0;
    for (int k = 0; k < 4; k++) begin
      i0 = clip_prompt(sums[k].ip);
      q0 = clip_prompt(sums[k].qp);
      i1 = clip_prompt(sums[k+1].ip);
      q1 = clip_prompt(sums[k+1].qp);
      re = i1 * i0 + q1 * q0;
      im = q1 * i0 - i1 * q0;
      if (corrected[k] != difference[k]) begin
        re = -re;
        im = -im;
      end
      x += WEIGHTS[k] * re;
      y += WEIGHTS[k] * im;
    end

    // Shift both down until they fit 34 bits, so the CORDIC keeps its headroom
    shift = 0;
    while ((x >>> shift) >= (longint'(1) << 33) || (x >>> shift) < -(longint'(1) << 33)
           || (y >>> shift) >= (longint'(1) << 33) || (y >>> shift) < -(longint'(1) << 33))
      shift++;
    x = x >>> shift;
    y = y >>> shift;
    if (x >= 0) angle = cordic_angle(x, y);
    else angle = cordic_angle(-x, -y) + (1 << 19);
    return signed20(angle & 32'h000F_FFFF);
  endfunction

  static function logic [31:0] aided_code_step(logic signed [31:0] carrier_step);
    longint aid;
    aid = (longint'(carrier_step) * 43577) >>> 26;
    return 32'(longint'(1) << 28) + 32'(aid);
  endfunction

  // Start command of an accepted request
  static function ch_cmd_t start_command(mrl_ffe_pkg::ffe_cfg_t cfg, mrl_acq_pkg::acq_result_t entry,
                                         sample_index_t request_next_index, output int steps,
                                         output bit overshoot);
    ch_cmd_t cmd;
    longint aid, code_step, m0, mb, ma, high, low, top, q9, q, position, offset;
    longint period, lead, periods, epoch, residue;
    sample_index_t start_index;

    // Code rate
    aid = (longint'(entry.frequency) * 43577) >>> 26;
    code_step = (longint'(1) << 28) + aid;

    // Fraction of the peak
    m0 = longint'(isqrt(entry.peak));
    mb = longint'(isqrt(entry.peak_before));
    ma = longint'(isqrt(entry.peak_after));
    high = ma > mb ? ma : mb;
    low = ma > mb ? mb : ma;
    top = m0 > high ? m0 : high;
    q9 = top == low ? 0 : (512 * (high - low)) / (2 * (top - low));
    q = (q9 + 1) / 2;
    position = ma > mb ? 256 * longint'(entry.code_phase) + q : 256 * longint'(entry.code_phase) - q;

    // Epoch offset and code period
    offset = 1023 * position;
    period = 16368 * ((longint'(1) << 32) - 16 * aid) + ((16368 * aid * aid) >>> 24);

    // First epoch at or after the lead
    lead = longint'(request_next_index + sample_index_t'(cfg.min_lead) - entry.snap_start_index);
    periods = ((4100 * lead) >>> 26) - 2;
    if (periods < 0) periods = 0;
    epoch = (offset <<< 17) + periods * period;
    steps = 0;
    while (epoch < (lead <<< 32)) begin
      epoch += period;
      steps++;
    end
    overshoot = periods > 0 && (offset <<< 17) + (periods - 1) * period >= (lead <<< 32);
    start_index = entry.snap_start_index + sample_index_t'((epoch + (longint'(1) << 32) - 1) >>> 32);
    residue = (-epoch) & 64'hFFFF_FFFF;

    cmd = '0;
    cmd.op = CMD_START;
    cmd.channel = cfg.channel;
    cmd.mode = MODE_ACQUIRE;
    cmd.g2_seed = g2_seed(cfg.prn);
    cmd.start_index = start_index;
    cmd.code_phase = 32'((longint'(residue) * code_step) >>> 32);
    cmd.code_step = 32'(code_step);
    cmd.carrier_step = entry.frequency;
    cmd.carrier_phase = '0;
    cmd.spacing = cfg.spacing;
    cmd.profile = cfg.profile;
    return cmd;
  endfunction

  // Refined rates and the power test of five sums
  static function ffe_refine_t refine(logic signed [31:0] frequency, dump_t sums[5],
                                      logic [31:0] threshold);
    ffe_refine_t result;
    int sorted[4];
    longint u, v, refined;

    // Powers and phases
    result.power = 0;
    for (int k = 0; k < 5; k++) begin
      u = sums[k].ip < 0 ? -longint'(sums[k].ip) : longint'(sums[k].ip);
      v = sums[k].qp < 0 ? -longint'(sums[k].qp) : longint'(sums[k].qp);
      if (u > (1 << 25) - 1) u = (1 << 25) - 1;
      if (v > (1 << 25) - 1) v = (1 << 25) - 1;
      result.power += longint'(u * u + v * v);
      result.angle[k] = sum_angle(sums[k].ip, sums[k].qp);
    end
    result.below_threshold = result.power < 5 * longint'(threshold) * 65536;

    // Phase steps and median
    for (int k = 0; k < 4; k++) begin
      result.difference[k] = signed20((result.angle[k+1] - result.angle[k]) & 32'h000F_FFFF);
      sorted[k] = result.difference[k];
    end
    // Sort by hand because sort() of a fixed int array in Verilator 5.052 orders the values as unsigned
    for (int i = 1; i < 4; i++)
      for (int j = i; j > 0 && sorted[j-1] > sorted[j]; j--) begin
        int swap = sorted[j];
        sorted[j] = sorted[j-1];
        sorted[j-1] = swap;
      end
    result.median = (sorted[1] + sorted[2]) >>> 1;

    // Flip correction and weighting
    for (int k = 0; k < 4; k++) begin
      if (result.difference[k] - result.median > (1 << 18))
        result.corrected[k] = result.difference[k] - (1 << 19);
      else if (result.difference[k] - result.median < -(1 << 18))
        result.corrected[k] = result.difference[k] + (1 << 19);
      else result.corrected[k] = result.difference[k];
    end
    result.weighted = 2 * result.corrected[0] + 3 * result.corrected[1] + 3 * result.corrected[2]
        + 2 * result.corrected[3];
    result.correction = (result.weighted * 419840 + (longint'(1) << 23)) >>> 24;

    // Same scale for the summed products, whose phase stands for a tenth of the weighted sum
    result.product_angle = product_phase(sums, result.corrected, result.difference);
    result.product_correction = (10 * longint'(result.product_angle) * 419840
                                 + (longint'(1) << 23)) >>> 24;
    result.product_carrier_step = clamp_carrier(longint'(frequency) + result.product_correction);

    // Refined rates
    refined = longint'(frequency) + result.correction;
    result.carrier_step = clamp_carrier(refined);
    result.code_step = aided_code_step(result.carrier_step);
    return result;
  endfunction
endclass
