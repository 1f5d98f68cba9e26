// xorshift64 so that both simulators draw the same numbers from the same seed
class ks_random;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((next() >> 16) % limit);
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(below(high - low + 1));
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  function int unsigned word();
    return int'(next() >> 32);
  endfunction
endclass
