// SECDED code sizes

package ebc_secded_pkg;

  // Hamming check bits for a data width
  function automatic int unsigned parity_bits(int unsigned data_width);
    int unsigned bits;
    bits = 2;
    while ((1 << bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  function automatic bit is_pow2(int unsigned value);
    return (value & (value - 1)) == 0;
  endfunction

  // Stored width of a protected word
  function automatic int unsigned code_width(int unsigned data_width);
    return data_width + parity_bits(data_width) + 1;
  endfunction

endpackage
