package tb_random;

  // xorshift32, so both simulators draw the same numbers
  class generator;
    logic [31:0] state;

    function new(input logic [31:0] seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function logic [63:0] next64();
      logic [31:0] high;
      high = next();
      return {high, next()};
    endfunction

    function int unsigned below(input int unsigned limit);
      return (limit == 0) ? 0 : int'(next() % limit);
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

endpackage
