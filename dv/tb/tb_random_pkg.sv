// Testbench random streams

package tb_random_pkg;

  localparam longint unsigned FnvOffset = 64'hcbf2_9ce4_8422_2325;
  localparam longint unsigned FnvPrime = 64'h0000_0100_0000_01b3;
  localparam longint unsigned Golden = 64'h9e37_79b9_7f4a_7c15;

  // Seed of the test, given by the runners as +seed
  function automatic int unsigned test_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "random: no +seed=N on the command line");
    return seed;
  endfunction

  // Hash a stream name and mix in the test seed, so that each stream depends on nothing else
  function automatic longint unsigned stream_seed(string name);
    longint unsigned hash;
    hash = FnvOffset;
    for (int i = 0; i < name.len(); i++) begin
      hash ^= 64'(name[i]);
      hash *= FnvPrime;
    end
    hash ^= 64'(test_seed()) * Golden;
    hash = (hash ^ (hash >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    hash = (hash ^ (hash >> 27)) * 64'h94d0_49bb_1331_11eb;
    hash ^= hash >> 31;
    return (hash == 0) ? Golden : hash;
  endfunction

  // One xorshift64* generator, named after its owner
  class tb_random;
    local longint unsigned state;

    function new(string name);
      state = stream_seed(name);
    endfunction

    function int unsigned word();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    // Draw from 0 to max, both included
    function int unsigned upto(int unsigned max);
      if (max == '1) return word();
      return word() % (max + 1);
    endfunction
  endclass

endpackage
