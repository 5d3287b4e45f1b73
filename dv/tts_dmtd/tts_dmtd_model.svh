// Reference model from the interface specification

class DmtdModel;
  static function real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Wrap a phase in cycles to [-1/2, 1/2)
  static function real wrap_cycles(real x);
    return x - $floor(x + 0.5);
  endfunction

  // Phase of a result in cycles
  static function real phase_cycles(logic signed [PHASE_W-1:0] phase);
    return real'(phase) / 65536.0;
  endfunction

  // True phase of two syntonized clocks: how far the reference edge comes after the local edge
  static function real true_phase(real local_rise, real ref_rise, real period);
    return wrap_cycles((ref_rise - local_rise) / period);
  endfunction

  // Beat periods in helper cycles for a helper at f * n_helper / (n_helper + 1)
  static function real ref_period(real n_helper);
    return n_helper;
  endfunction

  static function real local_period(real n_helper, real offset);
    return n_helper / (1.0 + offset * (n_helper + 1.0));
  endfunction

  // Flag rules on a measured period
  static function bit mismatch(int period, int k);
    int n;
    n = 1 << k;
    return period < n - n / 16 || period > n + n / 16;
  endfunction

  static function bit local_range(int period, int k);
    int n;
    n = 1 << k;
    return period < n - n / 4 || period > n + n / 2;
  endfunction

  // Change per beat of two phases, in 2^-16 cycle
  static function int wrapped_change(logic [PHASE_W-1:0] phase, logic [PHASE_W-1:0] previous);
    logic signed [PHASE_W-1:0] change;
    change = phase - previous;
    return int'(change);
  endfunction

  // Check the change per beat, the running phase and the window averages of one run, which
  // starts at run[0], against the rules of the specification. Returns an empty string when right.
  static function string check_run(const ref dmtd_record_t run[$], input int m);
    longint unwrap;
    longint sum;
    longint average;
    logic [UNWRAP_W-1:0] last_average;
    bit have_average;
    int window;
    int size;
    window = 1 << m;
    size = run.size();
    have_average = 0;
    unwrap = 0;
    sum = 0;
    last_average = '0;
    for (int i = 0; i < size; i++) begin
      tts_dmtd_result_t r;
      bit closes;
      r = run[i].result;
      if (i == 0) begin
        if (r.delta != 0) return $sformatf("first result of a run has change %0d", r.delta);
        unwrap = longint'(r.phase);
      end else begin
        tts_dmtd_result_t p;
        p = run[i-1].result;
        if (r.seq != p.seq + 8'd1)
          return $sformatf("result %0d has number %0d after %0d", i, r.seq, p.seq);
        if (int'(r.delta) != wrapped_change(r.phase, p.phase))
          return $sformatf(
              "result %0d: change %0d, phases %0d then %0d", i, int'(r.delta), p.phase, r.phase
          );
        unwrap += longint'(r.delta);
      end
      if (i % window == 0) sum = unwrap;
      else sum += unwrap;
      closes = i % window == window - 1;
      if (r.average_valid != closes)
        return $sformatf("result %0d of the run: average_valid %0d", i, r.average_valid);
      if (closes) begin
        average = sum >>> m;
        if (r.average != average[UNWRAP_W-1:0])
          return $sformatf("result %0d: average %0d, expected %0d", i, $signed(r.average), average);
        last_average = r.average;
        have_average = 1;
      end else if (have_average && r.average != last_average) begin
        return $sformatf("result %0d: average %0d changed without a closed window", i,
                         $signed(r.average));
      end
    end
    return "";
  endfunction

  // Running phase at the end of a run, from its results
  static function longint run_unwrap(const ref dmtd_record_t run[$]);
    longint unwrap;
    unwrap = 0;
    foreach (run[i]) begin
      if (i == 0) unwrap = longint'(run[i].result.phase);
      else unwrap += longint'(run[i].result.delta);
    end
    return unwrap;
  endfunction
endclass
