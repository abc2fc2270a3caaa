// GF(2^m) arithmetic for the testbenches, from log and antilog tables
package tb_gf_pkg;

  function automatic int poly_of(int m);
    case (m)
      2: return 'h7;
      3: return 'hB;
      default: return 'h13;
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

  function automatic int log_of(int m, int value);
    for (int power = 0; power < (1 << m) - 1; power++)
    if (alpha_power(m, power) == value) return power;
    return -1;
  endfunction

  function automatic int multiply(int m, int a, int b);
    int order = (1 << m) - 1;
    if (a == 0 || b == 0) return 0;
    return alpha_power(m, (log_of(m, a) + log_of(m, b)) % order);
  endfunction

endpackage
