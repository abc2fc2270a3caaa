// kl_popcount against $countones, exhaustive for small N
module tb;

  parameter N = 16;
  parameter VECTORS = 5000;

  localparam CW = $clog2(N + 1);

  reg  [ N-1:0] in = '0;
  wire [CW-1:0] count;

  kl_popcount #(
      .N(N)
  ) dut (
      .in   (in),
      .count(count)
  );

  initial begin
    #(VECTORS * 10 + (1 << 12) * 10 + 1000);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    automatic int errors = 0;
    automatic int total = (N <= 12) ? (1 << N) : VECTORS;
    for (int vector = 0; vector < total; vector++) begin
      if (N <= 12) in = N'(vector);
      else if (vector < 2) in = {N{vector[0]}};
      else for (int i = 0; i < N; i += 32) in[i+:32] = $urandom & $urandom;
      #5;
      if (count !== CW'($countones(in))) begin
        errors++;
        if (errors < 10) $error("count of %b: %0d, expected %0d", in, count, $countones(in));
      end
      #5;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
