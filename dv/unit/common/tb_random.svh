// Seeded xorshift generator shared by the unit testbenches.
logic [31:0] random_state;

function automatic void random_seed();
  random_state = 32'h1234_5678 ^ SEED;
endfunction

function automatic logic [31:0] random_word();
  random_state = random_state ^ (random_state << 13);
  random_state = random_state ^ (random_state >> 17);
  random_state = random_state ^ (random_state << 5);
  return random_state;
endfunction

function automatic bit random_chance(int percent);
  return int'(random_word() % 100) < percent;
endfunction

function automatic int random_below(int limit);
  return int'(random_word() % limit);
endfunction
