// ============================================================================
// tdmc_rng.sv : seeded random stream for testbench objects
// ============================================================================

// Each object owns its stream, so adding traffic on one port never changes the
// choices made on another. xorshift64* gives the same sequence on every
// simulator for a given seed.
class tdmc_rng;

  local bit [63:0] state;

  function new(bit [63:0] seed);
    reseed(seed);
  endfunction

  function void reseed(bit [63:0] seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h2545_f491_4f6c_dd1d;
    void'(next64());
  endfunction

  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function bit [31:0] next32();
    bit [63:0] value = next64();
    return value[63:32];
  endfunction

  // Uniform in [0, limit), limit > 0
  function int unsigned below(int unsigned limit);
    if (limit <= 1) return 0;
    return int'(next32() % limit);
  endfunction

  // Uniform in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  // True with the given percentage
  function bit percent(int unsigned value);
    if (value >= 100) return 1;
    return below(100) < value;
  endfunction

  // Uniform in [0, 1)
  function real unit();
    return real'(next32()) / 4294967296.0;
  endfunction

endclass
