// GF(2^m) arithmetic for the testbenches, written out from the field polynomials
package tb_gf_pkg;

  function automatic int poly_of(int m);
    case (m)
      2: return 'h7;  // x^2 + x + 1
      3: return 'hB;  // x^3 + x + 1
      4: return 'h13;  // x^4 + x + 1
      5: return 'h25;  // x^5 + x^2 + 1
      6: return 'h43;  // x^6 + x + 1
      default: $fatal(1, "no field of degree %0d", m);
    endcase
  endfunction

  // alpha^power by repeated multiplication by x
  function automatic int alpha_power(int m, int power);
    int value = 1;
    for (int step = 0; step < power; step++) begin
      value <<= 1;
      if (value >> m) value ^= poly_of(m);
    end
    return value;
  endfunction

  // shift and add, only the low m bits of each operand
  function automatic int multiply(int m, int a, int b);
    int mask = (1 << m) - 1;
    int shifted = a & mask;
    int product = 0;
    for (int bit_index = 0; bit_index < m; bit_index++) begin
      if ((b >> bit_index) & 1) product ^= shifted;
      shifted <<= 1;
      if (shifted >> m) shifted ^= poly_of(m);
    end
    return product;
  endfunction

endpackage
