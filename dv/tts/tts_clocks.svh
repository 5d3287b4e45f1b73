// Clock models

localparam int EDGE_RING = 8192;
localparam real NOMINAL_PERIOD_NS = 8.0;
localparam real MAX_SHIFT_NS = 0.25;

// Local oscillator on i_clk, steered by the DCO word
class TtsOscillator;
  virtual tts_if vif;
  TtsRng rng;
  real nominal;
  real offset;
  real gain;
  real noise;
  bit steered;
  real pending_shift;
  longint edges;
  real rise[EDGE_RING];
  real fall[EDGE_RING];

  function new(virtual tts_if pins, longint unsigned seed);
    vif = pins;
    rng = new(seed);
    nominal = NOMINAL_PERIOD_NS;
    offset = 0.0;
    gain = 4.0e-12;
    noise = 1.0e-8;
    steered = 1;
    pending_shift = 0.0;
    edges = 0;
  endfunction

  // Fractional frequency offset of the next cycle
  function real frequency_offset();
    real y;
    y = offset;
    if (steered && !$isunknown(vif.dco_word)) y += gain * real'(vif.dco_word);
    return y;
  endfunction

  // Move the following edges by delta ns, once
  function void shift(real delta);
    pending_shift += delta;
  endfunction

  function real rise_of(longint rising);
    return rise[rising%EDGE_RING];
  endfunction

  function real fall_of(longint rising);
    return fall[rising%EDGE_RING];
  endfunction

  task run(real start);
    real t;
    real period;
    t = start;
    vif.clk = 0;
    forever begin
      period = nominal / (1.0 + frequency_offset() + (noise != 0.0 ? noise * rng.gauss() : 0.0));
      // Take a phase shift at most a quarter of a nanosecond a cycle, so that no half cycle
      // becomes shorter than the 1 ns after a falling edge at which the APB driver samples
      if (pending_shift > MAX_SHIFT_NS) begin
        t += MAX_SHIFT_NS;
        pending_shift -= MAX_SHIFT_NS;
      end else if (pending_shift < -MAX_SHIFT_NS) begin
        t -= MAX_SHIFT_NS;
        pending_shift += MAX_SHIFT_NS;
      end else begin
        t += pending_shift;
        pending_shift = 0.0;
      end
      #(t - $realtime);
      rise[edges%EDGE_RING] = $realtime;
      edges++;
      vif.clk = 1;
      #(t + period / 2.0 - $realtime);
      fall[(edges-1)%EDGE_RING] = $realtime;
      vif.clk = 0;
      t += period;
    end
  endtask
endclass

// Clock on a fixed grid with white phase jitter, which can be stopped and restarted
class TtsGridClock;
  virtual tts_if vif;
  bit is_helper;
  string name;
  TtsRng rng;
  real period;
  real phase;
  real jitter;
  bit running;
  bit level;
  longint edges;
  longint grid_index;
  real rise[EDGE_RING];
  real ideal[EDGE_RING];

  function new(virtual tts_if pins, bit helper, string clock_name, real clock_period,
               real clock_phase, real rms_jitter, longint unsigned seed);
    vif = pins;
    is_helper = helper;
    name = clock_name;
    rng = new(seed);
    period = clock_period;
    phase = clock_phase;
    jitter = rms_jitter;
    running = 1;
    level = 0;
    edges = 0;
    grid_index = 0;
  endfunction

  function real rise_of(longint rising);
    return rise[rising%EDGE_RING];
  endfunction

  function real ideal_of(longint rising);
    return ideal[rising%EDGE_RING];
  endfunction

  // Ideal time of grid rising edge k
  function real grid_time(longint k);
    return phase + real'(k) * period;
  endfunction

  function void start();
    running = 1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  function real draw_jitter();
    return jitter != 0.0 ? jitter * rng.gauss() : 0.0;
  endfunction

  function void drive(logic value);
    if (is_helper) vif.clk_dmtd = value;
    else vif.clk_ref = value;
  endfunction

  task run();
    real t_rise;
    real t_fall;
    drive(0);
    forever begin
      if (!running) begin
        while (!running) #(period * 16.0);

        // Resume on the grid after the present time
        grid_index = longint'($floor(($realtime - phase) / period)) + 1;
      end
      t_rise = grid_time(grid_index);
      t_fall = t_rise + period / 2.0 + draw_jitter();
      t_rise += draw_jitter();
      if (t_rise > $realtime) #(t_rise - $realtime);
      ideal[edges%EDGE_RING] = grid_time(grid_index);
      rise[edges%EDGE_RING]  = $realtime;
      edges++;
      drive(1);
      if (t_fall > $realtime) #(t_fall - $realtime);
      drive(0);
      grid_index++;
    end
  endtask
endclass
