package tb_random_pkg;

  // xorshift state of the one testbench in this simulation
  longint unsigned state = 64'h1;

  function automatic void seed(longint unsigned value);
    state = (value == 0) ? 64'h1 : value;
  endfunction

  function automatic longint unsigned draw64();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned draw(int unsigned range);
    return int'(draw64() % 64'(range));
  endfunction

  function automatic bit chance(int pct);
    return draw(100) < pct;
  endfunction

endpackage
