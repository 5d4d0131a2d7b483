package lmj_secded_pkg;

  // hamming bits r for k data bits, smallest r with 2**r >= k + r + 1
  function automatic int unsigned hamming_bits(input int unsigned data_width);
    int unsigned bits;
    bits = 1;
    while ((2 ** bits) < data_width + bits + 1) bits++;
    return bits;
  endfunction

  // hamming bits plus the overall parity bit
  function automatic int unsigned check_bits(input int unsigned data_width);
    return hamming_bits(data_width) + 1;
  endfunction

  // code position of data bit index, counting from 1 and skipping the powers of two
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned skipped;
    skipped = 0;
    while ((2 ** skipped) <= index + 1 + skipped) skipped++;
    return index + 1 + skipped;
  endfunction

endpackage
