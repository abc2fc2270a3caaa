// Clock gate wrapper
//
// Synthesis maps it to the ASAP7 integrated clock gate. The latch model below
// is for simulation only and opens while the clock is low.
module kl_clock_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg enable_latch;

  always @(clk or en or test_en) begin
    if (!clk) enable_latch = en || test_en;
  end

  assign gclk = clk && enable_latch;
`endif

endmodule
