// Oscillator plant and floating-point loop

// Phase or time error of the disciplined clock, in the servo's error unit (2^-16 cycle for the
// DDMTD, 2^-16 ns for pulses and firmware). The phase integrates the frequency offset and the
// actuator every cycle.
class ServoPlant;
  real phase;
  real drift;
  real dco_gain;
  real rate_gain;
  real noise;
  ServoRng rng;

  function new(real phase, real drift, real dco_gain, real rate_gain, real noise,
               longint unsigned seed);
    this.phase = phase;
    this.drift = drift;
    this.dco_gain = dco_gain;
    this.rate_gain = rate_gain;
    this.noise = noise;
    rng = new(seed);
  endfunction

  function void advance(longint dco, longint rate, bit rate_enable);
    phase += drift + dco_gain * real'(dco);
    if (rate_enable) phase += rate_gain * real'(rate);
    if (noise != 0.0) phase += noise * (rng.uniform() - 0.5) * 3.4641016;
  endfunction

  function longint measure();
    return longint'($floor(phase));
  endfunction
endclass

// The same PI filter in real arithmetic, closed over the same plant. Each call takes one
// measurement, runs the filter and integrates the plant up to the next measurement, with the
// old output for the latency and the new one after it.
class ServoFloatLoop;
  real kp;
  real ki;
  real drift;
  real gain;
  int  interval;
  int  latency;
  bit  time_mode;
  real setpoint;
  real slew;

  real phase;
  real out;
  real integ;
  real target;
  real cycles;
  bit  aligned;

  function new(real kp, real ki, real drift, real gain, int interval, int latency, bit time_mode,
               real phase, real out);
    this.kp = kp;
    this.ki = ki;
    this.drift = drift;
    this.gain = gain;
    this.interval = interval;
    this.latency = latency;
    this.time_mode = time_mode;
    this.phase = phase;
    this.out = out;
    integ = out;
    setpoint = 0.0;
    slew = 0.0;
    target = 0.0;
    cycles = 0.0;
    aligned = time_mode;
  endfunction

  // Run one update with optional disturbances on the measurement, the output and the integrator
  function real update(real measure_bias = 0.0, real out_bias = 0.0, real integ_bias = 0.0);
    real measure;
    real error;
    real goal;
    real y;
    measure = phase + measure_bias;

    // Error against the slewed target
    if (time_mode) begin
      error = -measure;
    end else begin
      if (!aligned) begin
        cycles  = $floor((measure - setpoint + 32768.0) / 65536.0);
        target  = measure;
        aligned = 1;
      end else begin
        goal = setpoint + cycles * 65536.0;
        if (slew == 0.0 || (goal - target <= slew && target - goal <= slew)) target = goal;
        else if (goal > target) target += slew;
        else target -= slew;
      end
      error = target - measure;
    end

    // Filter
    integ += ki * error + integ_bias;
    y = kp * error + integ + out_bias;

    // Plant up to the next measurement
    phase += (drift + gain * out) * real'(latency) + (drift + gain * y) * real'(interval - latency);
    out = y;
    return error;
  endfunction

  // Sum of the magnitudes of the error's response to a unit impulse at one point
  static function real impulse_sum(real kp, real ki, real gain, int interval, int latency,
                                   int point, int length);
    ServoFloatLoop loop;
    real total;
    real error;
    loop  = new(kp, ki, 0.0, gain, interval, latency, 1, 0.0, 0.0);
    total = 0.0;
    for (int n = 0; n < length; n++) begin
      case (point)
        0:       error = loop.update(n == 0 ? 1.0 : 0.0, 0.0, 0.0);
        1:       error = loop.update(0.0, n == 0 ? 1.0 : 0.0, 0.0);
        default: error = loop.update(0.0, 0.0, n == 0 ? 1.0 : 0.0);
      endcase
      total += error < 0.0 ? -error : error;
    end
    return total;
  endfunction
endclass
