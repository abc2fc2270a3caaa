// kl_clock_gate: a pulse for every clock whose enable was high at the rising
// edge, no pulse otherwise, and no glitch from enable changes while the clock
// is high
module tb;

  parameter CYCLES = 5000;

  reg  clk = 1'b0;
  reg  en = 1'b0;
  reg  test_en = 1'b0;
  wire gclk;

  kl_clock_gate dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  int errors = 0;
  int pulses = 0;
  int expected_pulses = 0;
  bit open_at_edge = 1'b0;
  realtime rise_time;

  task automatic fail(input string message);
    errors++;
    if (errors < 10) $error("%s at %0t", message, $time);
  endtask

  // the gate must be open exactly when the enables were high at the edge
  always @(posedge clk) begin
    open_at_edge = en || test_en;
    if (open_at_edge) expected_pulses++;
    rise_time = $realtime;
  end

  always @(posedge gclk) begin
    pulses++;
    if (!clk || $realtime != rise_time) fail("gclk rose away from a clock edge");
    if (!open_at_edge) fail("gclk pulsed with the gate closed");
  end

  always @(negedge gclk) begin
    if (clk) fail("gclk fell while clk was high");
  end

  // gclk follows clk in open cycles and stays low in closed ones
  always @(clk) begin
    #1;
    if (clk && open_at_edge && !gclk) fail("gclk low in an open cycle");
    if (clk && !open_at_edge && gclk) fail("gclk high in a closed cycle");
  end

  initial begin
    int cycle;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // enables change in the low phase, and sometimes glitch in the high phase
      @(negedge clk);
      #($urandom_range(1, 4));
      en = $urandom_range(0, 1);
      test_en = ($urandom_range(0, 7) == 0);
      @(posedge clk);
      if ($urandom_range(0, 1)) begin
        #($urandom_range(1, 4));
        en = ~en;
        test_en = $urandom_range(0, 1);
      end
    end
    @(negedge clk);
    if (pulses != expected_pulses)
      fail($sformatf("%0d pulses, expected %0d", pulses, expected_pulses));
    if (expected_pulses < CYCLES / 3) fail("too few open cycles");
    $display("pulses %0d", pulses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
