// Seeded generator shared by the models. It does not depend on the
// simulator's own seeding. A seed still gives different runs in the two
// simulators, because only the first takes the clock's change from X to 0
// at time zero as a falling edge, on which the models draw.
class wh_tb_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  // xorshift64*
  function bit [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function int unsigned below(int unsigned count);
    bit [63:0] value;
    if (count == 0) return 0;
    value = next() >> 16;
    return int'(value % 64'(count));
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  function bit per_mille(int unsigned rate);
    return below(1000) < rate;
  endfunction

  function bit percent(int unsigned rate);
    return below(100) < rate;
  endfunction

  // Triangular distribution between low and high with its peak at mode
  function int unsigned triangle(int unsigned low, int unsigned mode, int unsigned high);
    real unit, span, left, value;
    if (high <= low) return low;
    if (mode < low) mode = low;
    if (mode > high) mode = high;
    unit = real'(below(1 << 20)) / real'(1 << 20);
    span = real'(high - low);
    left = real'(mode - low);
    if (unit < left / span) value = real'(low) + $sqrt(unit * span * left);
    else value = real'(high) - $sqrt((1.0 - unit) * span * (real'(high) - real'(mode)));
    return int'(value + 0.5);
  endfunction
endclass
