// kl_gf.vh: every product and inverse of every field up to GF_M_MAX against a
// shift-and-xor multiplier and log tables built here, a few products worked
// by hand, operand bits above m ignored, and 0 for the unused field codes,
// with the product through the multiplication matrix on every operand pair
module tb;
  parameter int GF_M_MAX = 4;

  localparam int N = 1 << GF_M_MAX;

  int errors = 0;
  int checks = 0;
  int expected_checks = 0;

  logic [2:0] m;
  logic [GF_M_MAX-1:0] a;
  logic [GF_M_MAX-1:0] b;
  wire [GF_M_MAX-1:0] product;
  wire [GF_M_MAX-1:0] matrix_product;
  wire [GF_M_MAX-1:0] inverse;

  gf_ops #(
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .m(m),
      .a(a),
      .b(b),
      .product(product),
      .matrix_product(matrix_product),
      .inverse(inverse)
  );

  // x^m written out as the lower terms of each primitive polynomial
  function automatic int polynomial(int field);
    case (field)
      2: return (1 << 2) | (1 << 1) | 1;  // x^2 + x + 1
      3: return (1 << 3) | (1 << 1) | 1;  // x^3 + x + 1
      4: return (1 << 4) | (1 << 1) | 1;  // x^4 + x + 1
      5: return (1 << 5) | (1 << 2) | 1;  // x^5 + x^2 + 1
      6: return (1 << 6) | (1 << 1) | 1;  // x^6 + x + 1
      default: return 0;
    endcase
  endfunction

  // multiply by x and reduce after every step
  function automatic int reference_mul(int field, int x, int y);
    int result = 0;
    int shifted = x;
    for (int bit_index = 0; bit_index < field; bit_index++) begin
      if ((y >> bit_index) & 1) result ^= shifted;
      shifted <<= 1;
      if (shifted & (1 << field)) shifted ^= polynomial(field);
    end
    return result;
  endfunction

  task automatic expect_value(input string what, input int got, input int expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 10) $error("%s: %0d, expected %0d", what, got, expected);
    end
  endtask

  task automatic apply(input int field, input int left, input int right);
    m = 3'(field);
    a = GF_M_MAX'(left);
    b = GF_M_MAX'(right);
    #1;
  endtask

  initial begin
    #1000000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    for (int field = 2; field <= GF_M_MAX; field++) begin
      automatic int order = (1 << field) - 1;
      int power[63];
      int log_of[64];
      automatic int element = 1;

      // powers of alpha = x
      for (int i = 0; i < order; i++) begin
        power[i] = element;
        log_of[element] = i;
        element = reference_mul(field, element, 2);
      end
      if (element != 1) $fatal(1, "polynomial for m = %0d is not primitive", field);

      for (int x = 0; x <= order; x++) begin
        for (int y = 0; y <= order; y++) begin
          apply(field, x, y);
          expect_value($sformatf("m %0d mul %0d %0d", field, x, y), product,
                       reference_mul(field, x, y));
          expect_value($sformatf("m %0d mul %0d %0d by logs", field, x, y), product,
                       (x == 0 || y == 0) ? 0 : power[(log_of[x]+log_of[y])%order]);
          expected_checks += 2;
        end
        expect_value($sformatf("m %0d inv %0d", field, x), inverse,
                     (x == 0) ? 0 : power[(order-log_of[x])%order]);
        if (x != 0) begin
          expect_value($sformatf("m %0d inv %0d times %0d", field, x, x), reference_mul(
                       field, x, inverse), 1);
          expected_checks++;
        end
        expected_checks++;
      end

      // operand bits at m and above are ignored
      for (int n = 0; n < 200; n++) begin
        automatic int x = $urandom_range(0, N - 1);
        automatic int y = $urandom_range(0, N - 1);
        apply(field, x, y);
        expect_value($sformatf("m %0d mul %0d %0d, high bits", field, x, y), product,
                     reference_mul(field, x & order, y & order));
        expect_value($sformatf("m %0d inv %0d, high bits", field, x), inverse,
                     (x & order) == 0 ? 0 : power[(order-log_of[x&order])%order]);
        expected_checks += 2;
      end
    end

    // worked by hand
    if (GF_M_MAX >= 5) begin
      apply(5, 16, 2);  // alpha^5 = alpha^2 + 1
      expect_value("GF(32) alpha^4 alpha", product, 5);
      apply(5, 16, 16);  // alpha^8 = alpha^5 + alpha^3 = alpha^3 + alpha^2 + 1
      expect_value("GF(32) alpha^4 alpha^4", product, 13);
      apply(5, 31, 31);  // squares of the terms: alpha^4 + alpha
      expect_value("GF(32) 31 squared", product, 18);
      apply(5, 2, 0);  // alpha (alpha^4 + alpha) = 1
      expect_value("GF(32) inverse of alpha", inverse, 18);
      expected_checks += 4;
    end
    if (GF_M_MAX >= 6) begin
      apply(6, 32, 2);  // alpha^6 = alpha + 1
      expect_value("GF(64) alpha^5 alpha", product, 3);
      apply(6, 32, 32);  // alpha^10 = alpha^5 + alpha^4
      expect_value("GF(64) alpha^5 alpha^5", product, 48);
      apply(6, 63, 63);  // squares of the terms: alpha^5 + alpha^3 + alpha
      expect_value("GF(64) 63 squared", product, 42);
      apply(6, 2, 0);  // alpha (alpha^5 + 1) = 1
      expect_value("GF(64) inverse of alpha", inverse, 33);
      expected_checks += 4;
    end

    // field codes outside 2 to GF_M_MAX give 0
    for (int field = 0; field < 8; field++) begin
      if (field >= 2 && field <= GF_M_MAX) continue;
      for (int x = 0; x < N; x++) begin
        apply(field, x, N - 1 - x);
        expect_value($sformatf("m %0d inv %0d", field, x), inverse, 0);
        expect_value($sformatf("m %0d mul %0d %0d", field, x, N - 1 - x), product, 0);
        expected_checks += 2;
      end
    end

    // product through the matrix, every field code and operand pair, high bits too
    for (int field = 0; field < 8; field++) begin
      automatic int low_mask = (field >= 2 && field <= GF_M_MAX) ? (1 << field) - 1 : 0;
      for (int x = 0; x < N; x++) begin
        for (int y = 0; y < N; y++) begin
          apply(field, x, y);
          expect_value($sformatf("m %0d matrix product %0d %0d", field, x, y), matrix_product,
                       low_mask == 0 ? 0 : reference_mul(field, x & low_mask, y & low_mask));
          expected_checks++;
        end
      end
    end

    $display("%0d checks", checks);
    if (checks != expected_checks || checks < 1000) $error("only %0d checks", checks);
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
