// kl_gf.vh functions on ports, so their lines are compiled as design code
module gf_ops (
    input  wire [2:0] m,
    input  wire [3:0] a,
    input  wire [3:0] b,
    output wire [3:0] product,
    output wire [3:0] inverse
);

  `include "kl_gf.vh"

  assign product = kl_gf_mul(m, a, b);
  assign inverse = kl_gf_inv(m, a);

endmodule
