// Acquisition reference model

package acq_model_pkg;
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
  import mrl_signal_pkg::*;

  localparam int POINTS = 2048;
  localparam int LOG2_POINTS = 11;
  localparam longint PHASE_MASK = (64'd1 << 39) - 1;
  localparam int MS_SAMPLES_SNAP = 2048;
  localparam int CANDIDATES = 4;
  localparam longint LINE_STEP = 262395;

  // Complex block of one transform
  class acq_points;
    int re[POINTS];
    int im[POINTS];
  endclass

  // Bit-exact transform of the FFT section
  class acq_fft;
    static int cos_table[POINTS];
    static int sin_table[POINTS];
    static bit table_ready = 0;

    static function void build_table();
      real angle;
      for (int e = 0; e < POINTS; e++) begin
        angle = 6.283185307179586 * real'(e) / real'(POINTS);
        cos_table[e] = int'($floor(32768.0 * $cos(angle) + 0.5));
        sin_table[e] = int'($floor(32768.0 * $sin(angle) + 0.5));
      end
      table_ready = 1;
    endfunction

    // Round v / 2^m to nearest, ties to even
    static function longint round_shift(longint v, int m);
      longint bit_m;
      if (m == 0) return v;
      bit_m = (v >>> m) & 1;
      return (v + (longint'(1) << (m - 1)) - 1 + bit_m) >>> m;
    endfunction

    static function int limit16(longint v);
      if (v > 32767) return 32767;
      if (v < -32768) return -32768;
      return int'(v);
    endfunction

    static function int negate(int v);
      return (v == -32768) ? 32767 : -v;
    endfunction

    static function int bit_reverse(int k);
      int r;
      r = 0;
      for (int b = 0; b < LOG2_POINTS; b++) r = (r << 1) | ((k >> b) & 1);
      return r;
    endfunction

    // Transform x in stream order, result indexed by frequency (or time) index
    static function void transform(acq_points x, bit inverse, int shift, acq_points y);
      int re[POINTS];
      int im[POINTS];
      int r_of_q[4] = '{0, 2, 1, 3};
      if (!table_ready) build_table();

      // Pre-shift every part
      for (int p = 0; p < POINTS; p++) begin
        re[p] = int'(round_shift(x.re[p], shift));
        im[p] = int'(round_shift(x.im[p], shift));
      end

      for (int s = 0; s < LOG2_POINTS; s++) begin
        int d;
        d = 1 << (LOG2_POINTS - 1 - s);

        // Rotate the fourth quarter by -j or +j
        if (s % 2 == 1) begin
          for (int p = 0; p < POINTS; p++) begin
            if (((p / d) % 4) == 3) begin
              int a, b;
              a = re[p];
              b = im[p];
              if (!inverse) begin
                re[p] = b;
                im[p] = negate(a);
              end else begin
                re[p] = negate(b);
                im[p] = a;
              end
            end
          end
        end

        // Butterflies with halving
        for (int p = 0; p < POINTS; p++) begin
          if (((p / d) % 2) == 0) begin
            longint ar, ai, br, bi;
            ar = re[p];
            ai = im[p];
            br = re[p+d];
            bi = im[p+d];
            re[p] = int'(round_shift(ar + br, 1));
            im[p] = int'(round_shift(ai + bi, 1));
            re[p+d] = int'(round_shift(ar - br, 1));
            im[p+d] = int'(round_shift(ai - bi, 1));
          end
        end

        // Twiddle on odd stages
        if ((s % 2 == 1) && (s <= LOG2_POINTS - 2)) begin
          int g;
          g = 1 << (LOG2_POINTS - s + 1);
          for (int p = 0; p < POINTS; p++) begin
            int q, n, e;
            longint a, b, c, sn;
            q = (p % g) / (g / 4);
            n = p % (g / 4);
            e = n * r_of_q[q] * (POINTS / g);
            c = cos_table[e];
            sn = inverse ? -sin_table[e] : sin_table[e];
            a = re[p];
            b = im[p];
            re[p] = limit16((a * c + b * sn + 16384) >>> 15);
            im[p] = limit16((b * c - a * sn + 16384) >>> 15);
          end
        end
      end

      // Undo the bit-reversed output order
      for (int p = 0; p < POINTS; p++) begin
        y.re[bit_reverse(p)] = re[p];
        y.im[bit_reverse(p)] = im[p];
      end
    endfunction
  endclass

  // One decided cell
  class acq_cell;
    int peak_index;
    longint peak;
    longint second;
    longint lower_neighbour;
    longint upper_neighbour;
    longint floor_level;
    int exponent;
    longint sum[POINTS];
    longint start_index;
    bit [31:0] frequency;
    int bin;

    function bit stronger_than(acq_cell other);
      return (peak << exponent) > (other.peak << other.exponent);
    endfunction
  endclass

  // Snapshot RAM contents and the front end path that fills it
  class acq_snapshot;
    bit [63:0] words[SNAP_WORDS];
    longint start_index;
    int length_ms;

    function new();
      foreach (words[w]) words[w] = '0;
    endfunction

    function int sample_i(int s);
      logic signed [3:0] v;
      v = snap_i(words[s/8], 3'(s % 8));
      return int'(v);
    endfunction

    function int sample_q(int s);
      logic signed [3:0] v;
      v = snap_q(words[s/8], 3'(s % 8));
      return int'(v);
    endfunction

    static function int scale_sum(int v);
      int magnitude;
      magnitude = (v < 0 ? -v : v);
      magnitude = (magnitude + 2) / 4;
      if (magnitude > 7) magnitude = 7;
      return (v < 0) ? -magnitude : magnitude;
    endfunction

    static function int saturate7(int v);
      if (v > 7) return 7;
      if (v < -7) return -7;
      return v;
    endfunction

    // Draw L ms from the RF model, mix from sample S on, resample and pack
    function void capture(mrl_rf_model rf, longint start, longint rf_start, int ms, bit [NCO_W-1:0] if_step);
      int sum_i, sum_q, output_index, total;
      bit [NCO_W-1:0] phase;
      start_index = start;
      length_ms = ms;
      rf.sample_number = rf_start;
      phase = NCO_W'(start * longint'(if_step));
      total = SAMPLES_PER_MS * ms;
      sum_i = 0;
      sum_q = 0;
      output_index = 0;
      for (int m = 0; m < total; m++) begin
        bit [RAW_W-1:0] raw_i, raw_q;
        int xi, xq, c, s, yi, yq, k;
        rf.next(raw_i, raw_q);
        xi = int'(decode_sign_magnitude(raw_i));
        xq = (rf.format == FORMAT_COMPLEX) ? int'(decode_sign_magnitude(raw_q)) : 0;
        c = int'(lo_cos(phase[31:29]));
        s = int'(lo_sin(phase[31:29]));
        phase = phase + if_step;
        yi = saturate7(xi * c + xq * s);
        yq = saturate7(xq * c - xi * s);

        // Close the output when the next input belongs to the next one
        k = (128 * (m + 1)) / 1023;
        sum_i += yi;
        sum_q += yq;
        if (k != output_index || m == total - 1) begin
          put(output_index, scale_sum(sum_i), scale_sum(sum_q));
          output_index++;
          sum_i = 0;
          sum_q = 0;
        end
      end
    endfunction

    function void put(int s, int value_i, int value_q);
      words[s/8][8*(s%8)+4+:4] = 4'(value_i);
      words[s/8][8*(s%8)+:4] = 4'(value_q);
    endfunction

    // Write the samples as text for the NumPy check
    function void dump(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot write %s", path);
      for (int s = 0; s < length_ms * MS_SAMPLES_SNAP; s++)
        $fwrite(fd, "%0d %0d\n", sample_i(s), sample_q(s));
      $fclose(fd);
    endfunction
  endclass

  // Search of the acquisition interface section
  class acq_model;
    acq_cfg_t cfg;
    acq_snapshot snapshot;
    acq_result_t results[PRN_COUNT];
    acq_result_t phase1_results[PRN_COUNT];
    acq_cell kept[PRN_COUNT];
    acq_cell candidates[PRN_COUNT][$];
    bit moved[PRN_COUNT];
    bit saturated;
    int detected_count;
    int transforms;
    int forward_slots;
    int blocks;
    int coherent;
    int half_count;
    int bin_step;
    int subbins;
    int spacing;
    int offset;
    int refine;
    int dump_prn;
    bit trace;
    int dump_fd;
    acq_points code_spectrum;
    bit long_search;
    acq_snapshot captures[$];

    static bit trace_checks = 0;

    function new();
      dump_prn = -1;
      trace = $test$plusargs("model_trace") || trace_checks;
      code_spectrum = new();
    endfunction

    function void make_code_spectrum(int prn_index);
      acq_points x;
      mrl_ca_code code;
      x = new();
      code = new(g2_seed(5'(prn_index)));
      for (int k = 0; k < POINTS; k++) begin
        x.re[k] = (code.chip_value[((2 * k + 1) * 1023) / 4096] < 0) ? -16383 : 16383;
        x.im[k] = 0;
      end
      acq_fft::transform(x, 1'b0, 0, code_spectrum);
      transforms++;
      forward_slots++;
    endfunction

    // Wipe, fold and correlate one block, return its power and exponent
    function int block_power(int block, bit [31:0] frequency, int replica_prn, int replica_phase,
                            output longint power[POINTS]);
      acq_points fold, spectrum, product, z;
      longint inc, phase;
      int largest, shift, gain, offset;
      mrl_ca_code code;
      fold = new();
      spectrum = new();
      product = new();
      z = new();
      gain = int'(fold_gain(coherent_e'(cfg.coherent)));
      if (replica_prn >= 0) code = new(g2_seed(5'(replica_prn)));

      // Wipe and fold T ms onto 2048 points
      inc = (longint'(1023) * longint'($signed(frequency))) & PHASE_MASK;
      offset = block * coherent * POINTS;
      for (int m = 0; m < coherent * POINTS; m++) begin
        int xi, xq, c, s, p;
        if (replica_prn >= 0) begin
          xi = (code.chip_value[((2 * ((m - replica_phase + POINTS) % POINTS) + 1) * 1023) / 4096] < 0) ? -1 : 1;
          xq = 0;
        end else begin
          xi = snapshot.sample_i(offset + m);
          xq = snapshot.sample_q(offset + m);
        end
        phase = (longint'(m) * inc) & PHASE_MASK;
        p = int'(phase >> 35);
        c = int'(wipe_cos(4'(p)));
        s = int'(wipe_sin(4'(p)));
        fold.re[m%POINTS] += xi * c + xq * s;
        fold.im[m%POINTS] += xq * c - xi * s;
      end
      for (int k = 0; k < POINTS; k++) begin
        fold.re[k] = fold.re[k] << gain;
        fold.im[k] = fold.im[k] << gain;
      end
      acq_fft::transform(fold, 1'b0, 0, spectrum);

      // Multiply by the conjugate code spectrum
      largest = 0;
      for (int f = 0; f < POINTS; f++) begin
        longint pr, pi;
        pr = longint'(spectrum.re[f]) * code_spectrum.re[f] + longint'(spectrum.im[f]) * code_spectrum.im[f];
        pi = longint'(spectrum.im[f]) * code_spectrum.re[f] - longint'(spectrum.re[f]) * code_spectrum.im[f];
        product.re[f] = limit_product(pr);
        product.im[f] = limit_product(pi);
        largest = max_magnitude(largest, product.re[f]);
        largest = max_magnitude(largest, product.im[f]);
      end

      shift = (largest < (1 << 14)) ? 0 : 1;
      acq_fft::transform(product, 1'b1, shift, z);
      transforms += 2;
      forward_slots++;
      for (int n = 0; n < POINTS; n++)
        power[n] = (longint'(z.re[n]) * z.re[n] + longint'(z.im[n]) * z.im[n]) >>> 4;
      return 2 * shift;
    endfunction

    function int limit_product(longint p);
      longint y;
      y = (p + 4) >>> 3;
      if (y > 32767) begin
        saturated = 1;
        return 32767;
      end
      if (y < -32767) begin
        saturated = 1;
        return -32767;
      end
      return int'(y);
    endfunction

    static function int max_magnitude(int largest, int v);
      int magnitude;
      magnitude = v < 0 ? -v : v;
      return magnitude > largest ? magnitude : largest;
    endfunction

    // Accumulate the blocks of one cell and find its peaks
    function acq_cell run_cell(bit [31:0] frequency, int block_count, int replica_prn, int replica_phase = 0);
      acq_cell candidate;
      longint power[POINTS];
      longint shifted[POINTS];
      int e, drift, capture_blocks;
      candidate = new();
      candidate.start_index = snapshot.start_index;
      capture_blocks = long_search ? 10 / coherent : block_count;
      drift = 0;
      for (int j = 0; j < block_count; j++) begin

        // Take the next capture of a long integration and its code drift
        if (long_search && replica_prn < 0 && j % capture_blocks == 0) begin
          next_capture();
          if (j == 0) candidate.start_index = snapshot.start_index;
          drift = code_drift(frequency, j / capture_blocks);
        end
        e = block_power(j % capture_blocks, frequency, replica_prn, replica_phase, power);
        foreach (power[n]) shifted[(n+drift)%POINTS] = power[n];
        if (j == 0) begin
          candidate.exponent = e;
          foreach (shifted[n]) candidate.sum[n] = shifted[n];
        end else begin
          int aligned;
          aligned = (e > candidate.exponent) ? e : candidate.exponent;
          foreach (shifted[n])
            candidate.sum[n] = (candidate.sum[n] >>> (aligned - candidate.exponent)) + (shifted[n] >>> (aligned - e));
          candidate.exponent = aligned;
        end
      end
      find_peaks(candidate);
      return candidate;
    endfunction

    // Accumulator offset of capture k, floor of (F * 1870 * k + 2^34) / 2^35
    static function int code_drift(bit [31:0] frequency, int k);
      longint numerator;
      numerator = longint'($signed(frequency)) * 1870 * k + (longint'(1) << 34);
      return int'((numerator >>> 35) & (POINTS - 1));
    endfunction

    function void next_capture();
      if (captures.size() == 0) $fatal(1, "acq model: the search used more captures than were taken");
      snapshot = captures.pop_front();
    endfunction

    static function void find_peaks(acq_cell candidate);
      int best;
      longint second;
      best = 0;
      for (int n = 1; n < POINTS; n++) if (candidate.sum[n] > candidate.sum[best]) best = n;
      second = 0;
      for (int n = 0; n < POINTS; n++) begin
        int distance;
        distance = (n - best + POINTS) % POINTS;
        if (distance >= 3 && distance <= POINTS - 3 && candidate.sum[n] > second) second = candidate.sum[n];
      end
      candidate.peak_index = best;
      candidate.peak = candidate.sum[best];
      candidate.second = second;
      candidate.lower_neighbour = candidate.sum[(best + POINTS - 1) % POINTS];
      candidate.upper_neighbour = candidate.sum[(best + 1) % POINTS];
      candidate.floor_level = 0;
      for (int n = 0; n < POINTS; n++) candidate.floor_level += candidate.sum[n];
      candidate.floor_level = candidate.floor_level >> LOG2_POINTS;
    endfunction

    function void fill_entry(int prn_index, acq_cell candidate, bit [31:0] frequency, int bin);
      acq_result_t entry;
      entry = '0;
      entry.valid = 1'b1;
      entry.code_phase = ACQ_INDEX_W'(candidate.peak_index);
      entry.frequency = frequency;
      entry.bin = BIN_W'(bin);
      entry.peak = POWER_W'(candidate.peak);
      entry.second_peak = POWER_W'(candidate.second);
      entry.peak_before = POWER_W'(candidate.lower_neighbour);
      entry.peak_after = POWER_W'(candidate.upper_neighbour);
      entry.exponent = EXPONENT_W'(candidate.exponent);
      entry.snap_start_index = candidate.start_index;
      results[prn_index] = entry;
    endfunction

    // Sub-bin count, spacing, offset and phase 2 offset of the grid table
    function void plan_grid();
      int step;
      step = (cfg.doppler_step == DOPPLER_STEP_250) ? 250 : (cfg.doppler_step == DOPPLER_STEP_500) ? 500 : 1000;
      bin_step = (step == 250) ? 65599 : (step == 500) ? 131197 : 262395;
      subbins = 1;
      spacing = bin_step;
      offset = 0;
      refine = (step == 250) ? 13120 : (step == 500) ? 26239 : 52479;
      case (coherent * 10000 + step)
        11000: set_plan(2, 131198, 65599, 26240);
        20500: set_plan(2, 65599, 32799, 13120);
        21000: set_plan(4, 65599, 98398, 13120);
        50250: set_plan(3, 21866, 21866, 4373);
        50500: set_plan(5, 26239, 52478, 5248);
        51000: set_plan(10, 26240, 118080, 5248);
        100250: set_plan(5, 13120, 26240, 2624);
        100500: set_plan(10, 13120, 59040, 2624);
        101000: set_plan(20, 13120, 124640, 2624);
        default: ;
      endcase
    endfunction

    function void set_plan(int count, int cell_spacing, int cell_offset, int refine_step);
      subbins = count;
      spacing = cell_spacing;
      offset = cell_offset;
      refine = refine_step;
    endfunction

    function bit [31:0] cell_frequency(int cell_number);
      return 32'($signed(cfg.doppler_center) - half_count * bin_step - offset + cell_number * spacing);
    endfunction

    // Phase 1, phase 2 and the cross-correlation check
    function void run(acq_snapshot snap, acq_cfg_t settings);
      bit refined_done[PRN_COUNT];
      cfg = settings;
      snapshot = snap;
      saturated = 0;
      detected_count = 0;
      transforms = 0;
      forward_slots = 0;
      coherent = int'(coherent_ms(coherent_e'(cfg.coherent)));
      blocks = int'(cfg.noncoherent_minus_one) + 1;
      long_search = blocks * coherent > 10;
      half_count = (cfg.bin_half_count > BIN_HALF_MAX) ? BIN_HALF_MAX : int'(cfg.bin_half_count);
      foreach (results[k]) results[k] = '0;
      plan_grid();
      foreach (refined_done[k]) refined_done[k] = 0;
      foreach (moved[k]) moved[k] = 0;

      for (int prn = 0; prn < PRN_COUNT; prn++) begin
        acq_cell best;
        candidates[prn].delete();
        if (!cfg.prn_mask[prn]) continue;
        make_code_spectrum(prn);
        for (int c = 0; c < (2 * half_count + 1) * subbins; c++) begin
          acq_cell candidate;
          candidate = run_cell(cell_frequency(c), blocks, -1);
          candidate.frequency = cell_frequency(c);
          candidate.bin = c / subbins;
          if (prn == dump_prn) dump_cell(c, candidate);
          keep_candidate(candidates[prn], candidate);
        end
        best = candidates[prn][0];
        fill_entry(prn, best, best.frequency, best.bin);
        if (passes_ratio(best)) begin
          results[prn].detected = 1'b1;
          detected_count++;
        end
        kept[prn] = best;
      end

      phase1_results = results;

      if (cfg.refine_enable && detected_count > 0) begin
        for (int prn = 0; prn < PRN_COUNT; prn++) begin
          bit [31:0] center, frequency;
          acq_cell best;
          acq_result_t entry;
          if (!results[prn].detected) continue;
          make_code_spectrum(prn);
          center = results[prn].frequency;
          best = kept[prn];
          frequency = center;
          for (int step = 0; step < 4; step++) begin
            bit [31:0] f;
            acq_cell candidate;
            int multiple;
            multiple = (step < 2) ? step - 2 : step - 1;
            f = center + 32'(multiple * refine);
            candidate = run_cell(f, blocks, -1);
            if (candidate.stronger_than(best)) begin
              best = candidate;
              frequency = f;
            end
          end
          entry = results[prn];
          fill_entry(prn, best, frequency, int'(entry.bin));
          results[prn].detected = entry.detected;
          results[prn].refined = !cfg.xcorr_enable;
          refined_done[prn] = 1;
          kept[prn] = best;
        end
      end

      // Measure every detected PRN again on fresh captures
      if (long_search) begin
        for (int prn = 0; prn < PRN_COUNT; prn++) begin
          acq_cell candidate;
          acq_result_t entry;
          if (!results[prn].detected) continue;
          make_code_spectrum(prn);
          candidate = run_cell(results[prn].frequency, blocks, -1);
          entry = results[prn];
          fill_entry(prn, candidate, entry.frequency, int'(entry.bin));
          results[prn].detected = entry.detected;
          results[prn].refined = entry.refined;
          kept[prn] = candidate;
        end
      end

      if (cfg.xcorr_enable) begin
        check_cross_correlation();
        foreach (refined_done[prn]) if (refined_done[prn] && !moved[prn]) results[prn].refined = 1'b1;
      end
    endfunction

    // Keep the strongest cells at distinct code phases, strongest first
    static function void keep_candidate(ref acq_cell list[$], input acq_cell found);
      bit near_any;
      bit beats_near;
      int position;
      near_any = 0;
      beats_near = 1;
      foreach (list[k]) begin
        if (phase_near(list[k].peak_index, found.peak_index)) begin
          near_any = 1;
          if (!found.stronger_than(list[k])) beats_near = 0;
        end
      end
      if (near_any && !beats_near) return;
      for (int k = list.size() - 1; k >= 0; k--)
        if (phase_near(list[k].peak_index, found.peak_index)) list.delete(k);
      if (list.size() == CANDIDATES) begin
        if (!found.stronger_than(list[CANDIDATES-1])) return;
        list.delete(CANDIDATES - 1);
      end
      position = 0;
      while (position < list.size() && !found.stronger_than(list[position])) position++;
      list.insert(position, found);
    endfunction

    static function bit phase_near(int a, int b);
      int distance;
      distance = (a - b) & (POINTS - 1);
      return distance <= 2 || distance >= POINTS - 2;
    endfunction

    function bit passes_ratio(acq_cell found);
      return found.peak > 0 && 32 * found.peak >= longint'(cfg.detect_ratio) * found.second;
    endfunction

    // Significant bits above bit 15
    static function int excess_bits(longint v);
      int k;
      k = 0;
      while ((v >> (16 + k)) != 0) k++;
      return k;
    endfunction

    // Compare a * 2^x <= b * 2^y without overflow
    static function bit scaled_at_most(longint a, int x, longint b, int y);
      if (a == 0) return 1;
      if (b == 0) return 0;
      while (x > y && a < (longint'(1) << 61)) begin
        a = a << 1;
        x--;
      end
      while (y > x && b < (longint'(1) << 61)) begin
        b = b << 1;
        y--;
      end
      if (x > y) return 0;
      if (y > x) return 1;
      return a <= b;
    endfunction

    static function bit scaled_greater(longint a, int x, longint b, int y);
      return !scaled_at_most(a, x, b, y);
    endfunction

    function void check_cross_correlation();
      int leader[2];
      int strong_count;
      acq_cell scale[2];
      acq_cell examined[PRN_COUNT][$];
      bit passing[PRN_COUNT][$];
      int last[PRN_COUNT];
      bit any;
      strong_count = 0;

      // Pick the two strongest detected PRNs
      for (int pick = 0; pick < 2; pick++) begin
        int chosen;
        chosen = -1;
        for (int prn = 0; prn < PRN_COUNT; prn++) begin
          if (!results[prn].detected) continue;
          if (pick == 1 && prn == leader[0]) continue;
          if (chosen < 0 || scaled_greater(results[prn].peak, results[prn].exponent,
                                           results[chosen].peak, results[chosen].exponent))
            chosen = prn;
        end
        if (chosen >= 0) begin
          leader[pick] = chosen;
          strong_count++;
        end
      end
      if (strong_count == 0) return;

      // Examine candidates up to the last one that passes the ratio test
      any = 0;
      for (int prn = 0; prn < PRN_COUNT; prn++) begin
        last[prn] = -1;
        if (!results[prn].valid) continue;
        examined[prn].push_back(entry_cell(prn));
        passing[prn].push_back(results[prn].detected);
        for (int k = 1; k < candidates[prn].size(); k++) begin
          examined[prn].push_back(candidates[prn][k]);
          passing[prn].push_back(passes_ratio(candidates[prn][k]));
        end
        foreach (passing[prn][k]) if (passing[prn][k]) last[prn] = k;
        for (int k = 0; k <= last[prn]; k++)
          for (int i = 0; i < strong_count; i++) if (is_checked(prn, examined[prn][k], leader[i])) any = 1;
      end
      if (!any) return;

      for (int i = 0; i < strong_count; i++) begin
        make_code_spectrum(leader[i]);
        scale[i] = run_cell(32'd0, 1, leader[i]);
      end

      // Judge the examined candidates of each PRN against each strong PRN
      for (int prn = 0; prn < PRN_COUNT; prn++) begin
        bit spectrum_made;
        bit leak[$];
        int chosen;
        spectrum_made = 0;
        for (int k = 0; k <= last[prn]; k++) begin
          leak.push_back(0);
          for (int i = 0; i < strong_count; i++) begin
            if (!is_checked(prn, examined[prn][k], leader[i])) continue;
            if (!spectrum_made) begin
              make_code_spectrum(prn);
              spectrum_made = 1;
            end
            if (is_leak(prn, k, examined[prn][k], leader[i], scale[i])) leak[k] = 1;
          end
        end

        // Report the first candidate that is not a leak
        chosen = -1;
        foreach (leak[k]) if (chosen < 0 && !leak[k]) chosen = k;
        if (chosen == 0 || last[prn] < 0) continue;
        if (chosen > 0 && passing[prn][chosen]) begin
          acq_result_t entry;
          entry = results[prn];
          fill_entry(prn, examined[prn][chosen], examined[prn][chosen].frequency, examined[prn][chosen].bin);
          results[prn].detected = 1'b1;
          results[prn].xcorr = 1'b1;
          results[prn].snap_start_index = entry.snap_start_index;
          moved[prn] = 1;
        end else begin
          results[prn].detected = 1'b0;
          results[prn].xcorr = 1'b1;
        end
      end
    endfunction

    // Kept result of a PRN as a candidate
    function acq_cell entry_cell(int prn);
      acq_cell found;
      found = new();
      found.peak_index = int'(results[prn].code_phase);
      found.peak = longint'(results[prn].peak);
      found.exponent = int'(results[prn].exponent);
      found.frequency = results[prn].frequency;
      found.floor_level = kept[prn].floor_level;
      return found;
    endfunction

    function bit is_checked(int prn, acq_cell found, int strong_prn);
      if (strong_prn == prn) return 0;
      return scaled_greater(results[strong_prn].peak, results[strong_prn].exponent,
                            found.peak, found.exponent + int'(cfg.guard_steps));
    endfunction

    // Replica frequency moved toward the nearest 1 kHz line by at most the strong PRN's uncertainty
    function bit [31:0] replica_frequency(bit [31:0] difference);
      longint line, error, uncertainty;
      line = (longint'($signed(difference)) * 16368 + (longint'(1) << 31)) >>> 32;
      error = longint'($signed(difference)) - line * LINE_STEP;
      uncertainty = cfg.refine_enable ? refine / 2 : spacing / 2;
      if (error > uncertainty) return difference - 32'(uncertainty);
      if (error < -uncertainty) return difference + 32'(uncertainty);
      return 32'(line * LINE_STEP);
    endfunction

    // Leak when the candidate is at most M/16 times the predicted leak plus its own floor
    function bit is_leak(int prn, int k, acq_cell found, int strong_prn, acq_cell scale);
      acq_result_t strong_entry;
      acq_cell predicted;
      bit [31:0] frequency;
      int lag, best_lag;
      longint level;
      bit [191:0] left, right;
      bit leak;
      strong_entry = results[strong_prn];
      frequency = replica_frequency(found.frequency - strong_entry.frequency);
      predicted = run_cell(frequency, 1, strong_prn, int'(strong_entry.code_phase));
      lag = found.peak_index;
      level = predicted.sum[lag];
      if (predicted.sum[(lag+POINTS-1)%POINTS] > level) level = predicted.sum[(lag+POINTS-1)%POINTS];
      if (predicted.sum[(lag+1)%POINTS] > level) level = predicted.sum[(lag+1)%POINTS];
      left = wide(16 * mantissa(found.peak) * mantissa(scale.peak),
                  found.exponent + scale.exponent + excess_bits(found.peak) + excess_bits(scale.peak));
      right = wide(mantissa(longint'(strong_entry.peak)) * mantissa(level),
                   int'(strong_entry.exponent) + predicted.exponent + excess_bits(longint'(strong_entry.peak)) +
                   excess_bits(level))
          + wide(mantissa(scale.peak) * mantissa(found.floor_level),
                 scale.exponent + found.exponent + excess_bits(scale.peak) + excess_bits(found.floor_level));
      right = right * cfg.xcorr_margin;
      leak = left <= right;
      if (trace) begin
        real observed, expected;
        best_lag = 0;
        for (int n = 1; n < POINTS; n++) if (predicted.sum[n] > predicted.sum[best_lag]) best_lag = n;
        observed = real'(found.peak) * (2.0 ** found.exponent) * real'(scale.peak) * (2.0 ** scale.exponent);
        expected = real'(strong_entry.peak) * (2.0 ** strong_entry.exponent) * real'(level) * (2.0 ** predicted.exponent)
            + real'(scale.peak) * (2.0 ** scale.exponent) * real'(found.floor_level) * (2.0 ** found.exponent);
        $display("acq: model: PRN %0d candidate %0d at n=%0d %0d against PRN %0d: predicted maximum at n=%0d, level at n %.2f of it, observed %.2f of the prediction%s",
                 prn + 1, k, found.peak_index, $signed(found.frequency), strong_prn + 1,
                 best_lag,
                 real'(level) / real'(predicted.sum[best_lag] > 0 ? predicted.sum[best_lag] : 1),
                 observed / (expected > 0.0 ? expected : 1.0), leak ? ", leak" : "");
      end
      return leak;
    endfunction

    static function bit [191:0] wide(longint value, int shift);
      return 192'(value) << shift;
    endfunction

    static function longint mantissa(longint v);
      return v >> excess_bits(v);
    endfunction

    // Map of one PRN for the NumPy check
    function void dump_cell(int c, acq_cell candidate);
      if (dump_fd == 0) return;
      $fwrite(dump_fd, "cell %0d %0d %0d\n", c, $signed(cell_frequency(c)), candidate.exponent);
      for (int n = 0; n < POINTS; n++) $fwrite(dump_fd, "%0d\n", candidate.sum[n]);
    endfunction
  endclass

endpackage
