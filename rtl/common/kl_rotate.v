// Lane rotator: output lane i takes input lane (i + amount) mod LANES
//
// One mux level per bit of amount, each rotating by a power of two.
module kl_rotate #(
    parameter LANES = 16,
    parameter W = 5
) (
    input  [    LANES * W - 1 : 0] in,
    input  [$clog2(LANES) - 1 : 0] amount,
    output [    LANES * W - 1 : 0] out
);

  localparam LEVELS = $clog2(LANES);
  localparam BITS = LANES * W;

  wire [BITS - 1 : 0] level[0 : LEVELS];

  assign level[0] = in;

  genvar stage;
  generate
    for (stage = 0; stage < LEVELS; stage = stage + 1) begin : g_stage
      localparam SHIFT = (1 << stage) * W;
      wire [BITS - 1 : 0] rotated = {level[stage][SHIFT-1:0], level[stage][BITS-1:SHIFT]};
      assign level[stage+1] = amount[stage] ? rotated : level[stage];
    end
  endgenerate

  assign out = level[LEVELS];

endmodule
