// Seeded noise generator

class TtsRng;
  local longint unsigned state[4];
  local bit has_spare;
  local real spare;

  function new(longint unsigned seed);
    longint unsigned x;
    x = seed;
    for (int i = 0; i < 4; i++) begin
      x += 64'h9E37_79B9_7F4A_7C15;
      state[i] = mix(x);
    end
    has_spare = 0;
    spare = 0.0;
  endfunction

  static function longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  static function longint unsigned rotl(longint unsigned value, int shift);
    return (value << shift) | (value >> (64 - shift));
  endfunction

  // Draw the next xoshiro256** word
  function longint unsigned next64();
    longint unsigned result;
    longint unsigned t;
    result = rotl(state[1] * 5, 7) * 9;
    t = state[1] << 17;
    state[2] ^= state[0];
    state[3] ^= state[1];
    state[1] ^= state[2];
    state[0] ^= state[3];
    state[2] ^= t;
    state[3] = rotl(state[3], 45);
    return result;
  endfunction

  // Return a uniform value in (0, 1)
  function real uniform();
    longint top;
    top = longint'(next64() >> 11);
    return (real'(top) + 0.5) / 9007199254740992.0;
  endfunction

  function longint below(longint limit);
    return longint'(next64() % 64'(limit));
  endfunction

  function longint range(longint low, longint high);
    return low + below(high - low + 1);
  endfunction

  // Return a unit normal value by Box-Muller, keeping the second value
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
