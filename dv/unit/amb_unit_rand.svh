// ============================================================================
// amb_unit_rand.svh : xorshift random helpers for unit testbenches
// ============================================================================

// Included inside a testbench module, found through the -I of dv/unit in
// every unit build. Each testbench seeds rng_state once from its SEED
// parameter or plusarg through rnd_seed.

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  // A zero state would stay zero forever, so it is replaced
  function automatic void rnd_seed(longint unsigned seed);
    rng_state = (seed == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed;
  endfunction

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Uniform in 0 to range - 1
  function automatic int unsigned rnd(int unsigned range);
    if (range == 0) return 0;
    return 32'(rnd64() % longint'(range));
  endfunction

  // Uniform in low to high, both included
  function automatic int rnd_between(int low, int high);
    if (high <= low) return low;
    return low + int'(rnd(32'(high - low + 1)));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction
