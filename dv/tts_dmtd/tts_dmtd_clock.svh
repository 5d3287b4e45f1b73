// Clock source with phase, frequency and jitter

typedef enum int {
  CLOCK_LOCAL,
  CLOCK_REF,
  CLOCK_HELPER
} clock_e;

class DmtdClock;
  local virtual tts_dmtd_if vif;
  local clock_e which;
  local DmtdRng rng;
  local real base;
  local longint count;
  local real period;
  local bit running;
  real jitter;

  function new(virtual tts_dmtd_if vif, clock_e which, real period, real first_rise,
               longint unsigned seed);
    this.vif = vif;
    this.which = which;
    this.period = period;
    this.base = first_rise;
    this.count = 0;
    this.running = 1;
    this.jitter = 0.0;
    rng = new(seed);
  endfunction

  local function void drive(logic value);
    case (which)
      CLOCK_LOCAL: vif.clk = value;
      CLOCK_REF: vif.clk_ref = value;
      default: vif.clk_dmtd = value;
    endcase
  endfunction

  // Ideal time of the next rising edge. Edges are placed from a base and a count, so that no
  // rounding accumulates over millions of cycles.
  function real next_rise();
    return base + real'(count) * period;
  endfunction

  // Cycles of this clock from its grid origin to a time
  function real phase_at(real at);
    return (at - base) / period;
  endfunction

  function real get_period();
    return period;
  endfunction

  // Change the period from the next edge on
  function void set_period(real value);
    base   = next_rise();
    count  = 0;
    period = value;
  endfunction

  // Move every later edge by a delay
  function void shift(real delay);
    base += delay;
  endfunction

  function void stop();
    running = 0;
  endfunction

  function void start();
    running = 1;
  endfunction

  task run();
    real rise;
    real fall;
    forever begin
      // Hold low while stopped, and keep the edge grid
      while (!running) begin
        drive(1'b0);
        #(period);
      end
      while (next_rise() < $realtime) count++;
      rise = next_rise() + jitter * rng.gauss();
      if (rise < $realtime) rise = $realtime;
      #(rise - $realtime);
      drive(1'b1);
      fall = next_rise() + period / 2.0 + jitter * rng.gauss();
      if (fall <= $realtime) fall = $realtime + period / 4.0;
      #(fall - $realtime);
      drive(1'b0);
      count++;
    end
  endtask
endclass
