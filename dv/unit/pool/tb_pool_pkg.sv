// Random source for the pool testbenches
package tb_pool_pkg;

  // xorshift64*, seeded from +seed, so the stimulus does not depend on the
  // simulator's own random state
  class tb_pool_random;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'h9e3779b9 ^ seed, 32'h1f83d9ab ^ stream} | 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545f4914f6cdd1d;
    endfunction

    function int range(int low, int high);
      return low + int'((next() >> 32) % 64'(longint'(high) - longint'(low) + 1));
    endfunction

    // True with the given chance in percent
    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic int unsigned plusarg_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    return seed;
  endfunction

endpackage
