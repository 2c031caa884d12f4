package tb_unit_pkg;

  // Each simulation runs one unit testbench, so the tally and the generator
  // state are kept in the package.

  localparam int MessageLimit = 20;

  // tally
  int passed = 0;
  int failed = 0;

  // Every failure is counted but only the first ones are printed, to keep the
  // log of a broken unit short.
  function automatic void fail(input string what);
    failed++;
    if (failed <= MessageLimit) $error("%s", what);
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) passed++;
    else fail(what);
  endfunction

  // xorshift generators
  // They give the same sequence from a seed in every simulator, which $urandom
  // does not. Both are kept so that each testbench keeps its own stimulus.
  typedef enum bit {
    Xorshift32,
    Xorshift64
  } generator_e;

  generator_e random_generator = Xorshift32;
  longint unsigned random_state = 0;

  // shifts 13, 17 and 5, with one in place of a zero start
  function automatic void seed_xorshift32(input int unsigned start);
    random_generator = Xorshift32;
    random_state = (start == 0) ? 1 : start;
  endfunction

  // shifts 13, 7 and 17, returning the low word, after four dropped steps
  function automatic void seed_xorshift64(input longint unsigned start);
    random_generator = Xorshift64;
    random_state = start;
    repeat (4) void'(rand32());
  endfunction

  function automatic int unsigned rand32();
    int unsigned word;
    if (random_generator == Xorshift64) begin
      random_state ^= random_state << 13;
      random_state ^= random_state >> 7;
      random_state ^= random_state << 17;
      return random_state[31:0];
    end
    word = random_state[31:0];
    word ^= word << 13;
    word ^= word >> 17;
    word ^= word << 5;
    random_state = word;
    return word;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return rand32() % range;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return rand_range(0, 99) < percent;
  endfunction

endpackage
