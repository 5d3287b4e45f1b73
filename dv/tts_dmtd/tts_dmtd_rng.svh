// Seeded random numbers

class DmtdRng;
  local longint unsigned state;
  local bit has_spare;
  local real spare;

  function new(longint unsigned seed);
    state = seed;
    has_spare = 0;
    spare = 0.0;
  endfunction

  // Draw the next splitmix64 word
  function longint unsigned next64();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in (0, 1)
  function real uniform();
    return (real'(next64() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function int below(int limit);
    return int'(next64() % 64'(limit));
  endfunction

  // Unit normal by Box-Muller, keeping the second value
  function real gauss();
    real radius;
    real angle;
    if (has_spare) begin
      has_spare = 0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * 3.14159265358979323846 * uniform();
    spare = radius * $sin(angle);
    has_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass
