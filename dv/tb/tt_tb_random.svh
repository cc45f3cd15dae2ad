  // RANDOM NUMBERS
  // A private xorshift generator keeps every test repeatable across simulator versions.
  longint unsigned rng_state = 64'h9E3779B97F4A7C15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E3779B97F4A7C15 ^ (64'(seed) * 64'hBF58476D1CE4E5B9);
    if (rng_state == 0) rng_state = 1;
    for (int i = 0; i < 8; i++) void'(rng_next());
  endfunction

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned rnd32();
    return int'(rng_next() >> 16);
  endfunction

  // uniform in 0 to n-1
  function automatic int unsigned rnd(int unsigned n);
    if (n <= 1) return 0;
    return int'((rng_next() >> 11) % 64'(n));
  endfunction

  // uniform in lo to hi
  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd(hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction
