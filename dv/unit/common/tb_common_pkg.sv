// Stimulus generator and result bookkeeping for tb_common
package tb_common_pkg;

  // xorshift64* so that every build sees the same stimulus for a given seed
  class tb_random;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'h9e3779b9 ^ seed, 32'h7f4a7c15 ^ stream} | 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545f4914f6cdd1d;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next() >> 32) % limit;
    endfunction

    // True with the given chance in percent
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // A random word of any width, filled 64 bits at a time from the low end
  class tb_word #(
      parameter int WIDTH = 64
  );
    static function logic [WIDTH-1:0] random(tb_random rng);
      logic [WIDTH-1:0] word;
      bit   [     63:0] chunk;
      for (int i = 0; i < WIDTH; i++) begin
        if (i % 64 == 0) begin
          chunk = rng.next();
        end
        word[i] = chunk[i%64];
      end
      return word;
    endfunction
  endclass

  int unsigned checks_finished = 0;
  int unsigned total_errors = 0;

  function automatic int unsigned plusarg_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    return seed;
  endfunction

  function automatic void finish_check(string name, int unsigned errors, bit [63:0] signature);
    $display("%s: %0d errors, signature %016h", name, errors, signature);
    total_errors += errors;
    checks_finished++;
  endfunction

endpackage
