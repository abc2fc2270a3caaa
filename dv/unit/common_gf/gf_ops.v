// kl_gf.vh functions on ports, so their lines are compiled as design code
module gf_ops #(
    parameter integer GF_M_MAX = 4
) (
    input  wire [         2:0] m,
    input  wire [GF_M_MAX-1:0] a,
    input  wire [GF_M_MAX-1:0] b,
    output wire [GF_M_MAX-1:0] product,
    output wire [GF_M_MAX-1:0] matrix_product,
    output wire [GF_M_MAX-1:0] inverse
);

  `include "kl_gf.vh"

  assign product = kl_gf_mul(m, a, b);
  assign matrix_product = kl_gf_matrix_product(kl_gf_mul_matrix(m, a), b);
  assign inverse = kl_gf_inv(m, a);

endmodule
