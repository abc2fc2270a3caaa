// kl_gf.vh: every product and inverse in GF(4), GF(8) and GF(16) against
// log and antilog tables built by repeated multiplication by x
module tb;

  `include "kl_gf.vh"

  int errors = 0;
  int checks = 0;

  task automatic expect_value(input string what, input int got, input int expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 10) $error("%s: %0d, expected %0d", what, got, expected);
    end
  endtask

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int polynomial[5];
    polynomial[2] = 'b111;
    polynomial[3] = 'b1011;
    polynomial[4] = 'b10011;

    for (int m = 2; m <= 4; m++) begin
      automatic int order = (1 << m) - 1;
      int power[15];
      int log_of[16];
      automatic int element = 1;

      // powers of alpha = x
      for (int i = 0; i < order; i++) begin
        power[i] = element;
        log_of[element] = i;
        element = element << 1;
        if (element & (1 << m)) element = element ^ polynomial[m];
      end
      if (element != 1) $fatal(1, "polynomial for m = %0d is not primitive", m);

      for (int a = 0; a <= order; a++) begin
        for (int b = 0; b <= order; b++) begin
          automatic int product = (a == 0 || b == 0) ? 0 : power[(log_of[a]+log_of[b])%order];
          expect_value($sformatf("m %0d mul %0d %0d", m, a, b), kl_gf_mul(3'(m), 4'(a), 4'(b)),
                       product);
        end
        expect_value($sformatf("m %0d inv %0d", m, a), kl_gf_inv(3'(m), 4'(a)),
                     (a == 0) ? 0 : power[(order-log_of[a])%order]);
      end
    end

    if (checks != 16 + 64 + 256 + 4 + 8 + 16) $error("only %0d checks", checks);
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
