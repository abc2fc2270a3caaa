// kl_gf.vh: every product and inverse in GF(4), GF(8) and GF(16) against
// log and antilog tables built by repeated multiplication by x, and 0 for the
// unused field codes
module tb;

  int errors = 0;
  int checks = 0;

  logic [2:0] m;
  logic [3:0] a;
  logic [3:0] b;
  wire [3:0] product;
  wire [3:0] inverse;

  gf_ops dut (
      .m(m),
      .a(a),
      .b(b),
      .product(product),
      .inverse(inverse)
  );

  task automatic expect_value(input string what, input int got, input int expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 10) $error("%s: %0d, expected %0d", what, got, expected);
    end
  endtask

  task automatic apply(input int field, input int left, input int right);
    m = 3'(field);
    a = 4'(left);
    b = 4'(right);
    #1;
  endtask

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int polynomial  [5];
    int unused_codes[5];
    polynomial[2] = 'b111;
    polynomial[3] = 'b1011;
    polynomial[4] = 'b10011;
    unused_codes  = '{0, 1, 5, 6, 7};

    for (int field = 2; field <= 4; field++) begin
      automatic int order = (1 << field) - 1;
      int power[15];
      int log_of[16];
      automatic int element = 1;

      // powers of alpha = x
      for (int i = 0; i < order; i++) begin
        power[i] = element;
        log_of[element] = i;
        element = element << 1;
        if (element & (1 << field)) element = element ^ polynomial[field];
      end
      if (element != 1) $fatal(1, "polynomial for m = %0d is not primitive", field);

      for (int x = 0; x <= order; x++) begin
        for (int y = 0; y <= order; y++) begin
          apply(field, x, y);
          expect_value($sformatf("m %0d mul %0d %0d", field, x, y), product,
                       (x == 0 || y == 0) ? 0 : power[(log_of[x]+log_of[y])%order]);
        end
        expect_value($sformatf("m %0d inv %0d", field, x), inverse,
                     (x == 0) ? 0 : power[(order-log_of[x])%order]);
      end
    end

    // field codes outside 2 to 4 give 0
    foreach (unused_codes[i]) begin
      for (int x = 0; x < 16; x++) begin
        apply(unused_codes[i], x, 15 - x);
        expect_value($sformatf("m %0d inv %0d", unused_codes[i], x), inverse, 0);
        expect_value($sformatf("m %0d mul %0d %0d", unused_codes[i], x, 15 - x), product, 0);
      end
    end

    if (checks != 16 + 64 + 256 + 4 + 8 + 16 + 5 * 32) $error("only %0d checks", checks);
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
