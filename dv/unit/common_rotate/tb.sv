// kl_rotate: output lane i is input lane (i + amount) mod LANES
module tb;

  parameter LANES = 16;
  parameter W = 5;
  parameter VECTORS = 5000;

  localparam AW = $clog2(LANES);

  reg [LANES*W-1:0] in = '0;
  reg [AW-1:0] amount = '0;
  wire [LANES*W-1:0] out;

  kl_rotate #(
      .LANES(LANES),
      .W    (W)
  ) dut (
      .in    (in),
      .amount(amount),
      .out   (out)
  );

  initial begin
    #(VECTORS * 10 + 1000);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    automatic int errors = 0;
    for (int vector = 0; vector < VECTORS; vector++) begin
      for (int lane = 0; lane < LANES; lane++) in[lane*W+:W] = W'($urandom);
      amount = (vector < LANES) ? AW'(vector) : AW'($urandom_range(0, LANES - 1));
      #5;
      for (int lane = 0; lane < LANES; lane++) begin
        if (out[lane*W+:W] !== in[((lane+amount)%LANES)*W+:W]) begin
          errors++;
          if (errors < 10)
            $error(
                "amount %0d lane %0d: %h, expected %h",
                amount,
                lane,
                out[lane*W+:W],
                in[((lane+amount)%LANES)*W+:W]
            );
        end
      end
      #5;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
