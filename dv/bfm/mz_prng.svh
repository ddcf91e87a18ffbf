// Seeded generator

// Draws of the testbench's own, so that every simulator takes the same numbers from a seed
class mz_prng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
  endfunction

  // xorshift64*
  function int unsigned word();
    longint unsigned product;
    state   = state ^ (state >> 12);
    state   = state ^ (state << 25);
    state   = state ^ (state >> 27);
    product = state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  // A number from low to high, bounds in either order, as $urandom_range takes them
  function int unsigned range(int unsigned first, int unsigned second = 0);
    int unsigned low = (first < second) ? first : second;
    int unsigned high = (first < second) ? second : first;
    longint unsigned span = longint'(high) - longint'(low) + 1;
    return low + int'(longint'(word()) % span);
  endfunction

  // True in about percent of the calls
  function bit chance(int percent);
    if (percent <= 0) return 1'b0;
    return range(99) < percent;
  endfunction
endclass
