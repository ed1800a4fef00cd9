// Xorshift on the including bench's seed, which sticks at zero
function automatic bit [31:0] next32();
  seed ^= seed << 13;
  seed ^= seed >> 17;
  seed ^= seed << 5;
  return seed;
endfunction

function automatic int uniform(input int low, input int high);
  return low + int'(next32() % (high - low + 1));
endfunction
