// nj_tb_rand_pkg: random number generators of the unit benches' models, one per source.
//
// A model that draws from the simulator's shared generator ($urandom) gets values that
// depend on the order in which the simulator runs every model's draws within a cycle, and
// that order changes with the build (instrumentation, an unrelated module). Each random
// source therefore owns an nj_tb_rand object: a SplitMix64 generator whose state starts
// from the test's seed (+seed=N, default 1) and the source's name (the model's instance
// path and a label, hashed with FNV-1a), so a source's sequence depends only on the seed
// and its name. urange(max, min) has $urandom_range's meaning (the bounds in either order).
package nj_tb_rand_pkg;

  localparam longint unsigned FnvOffset = 64'hcbf2_9ce4_8422_2325;
  localparam longint unsigned FnvPrime = 64'h0000_0100_0000_01b3;
  localparam longint unsigned GoldenGamma = 64'h9e37_79b9_7f4a_7c15;

  // The test's seed (+seed=N; 1 without it).
  function automatic longint unsigned test_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return longint'(seed);
  endfunction

  function automatic longint unsigned name_hash(string name);
    longint unsigned h;
    h = FnvOffset;
    for (int i = 0; i < name.len(); i++) begin
      h = (h ^ {56'd0, name[i]}) * FnvPrime;
    end
    return h;
  endfunction

  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  class nj_tb_rand;
    local longint unsigned state;
    string name;

    // name: the source (instance path and label); the generator starts from the test's seed.
    function new(string name);
      this.name = name;
      reseed(test_seed());
    endfunction

    function void reseed(longint unsigned seed);
      state = mix64(seed ^ mix64(name_hash(name)));
    endfunction

    function longint unsigned next64();
      state = state + GoldenGamma;
      return mix64(state);
    endfunction

    function int unsigned urandom();
      return int'(next64() >> 32);
    endfunction

    // A value in [min(a, b), max(a, b)], as $urandom_range(a, b).
    function int unsigned urange(int unsigned a, int unsigned b = 0);
      longint unsigned lo;
      longint unsigned span;
      lo   = (a < b) ? longint'(a) : longint'(b);
      span = ((a < b) ? longint'(b) : longint'(a)) - lo + 1;
      return int'(lo + (next64() % span));
    endfunction

    // 1 with probability pct percent.
    function bit chance(int unsigned pct);
      return urange(99) < pct;
    endfunction
  endclass

endpackage
