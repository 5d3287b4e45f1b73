// Seeded generator

class ServoRng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    void'(next64());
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

  function int below(int limit);
    return int'(next64() % 64'(limit));
  endfunction

  function longint range(longint low, longint high);
    return low + longint'(next64() % 64'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Return a uniform value in [0, 1)
  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction
endclass
