// Cover points of the circulant sizes and shifts that reach the permutation
`include "kl_defs.vh"

module kl_msgmem_perm_cov (
    input logic clk,
    input logic rst_n,

    input logic                   step_valid,
    input logic                   step_ready,
    input logic [`KL_SHIFT_W-1:0] step_shift,
    input logic [    `KL_Z_W-1:0] step_z
);

  // checks begin at the first reset edge
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire checked_rst_n = rst_n && reset_seen;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire step_take = step_valid && step_ready;

  c_z16_shift15 :
  cover property (step_take && step_z == 8'd16 && step_shift == 7'd15);
  c_z128 :
  cover property (step_take && step_z == 8'd128);
  c_z128_shift127 :
  cover property (step_take && step_z == 8'd128 && step_shift == 7'd127);

endmodule

bind kl_msgmem_perm kl_msgmem_perm_cov u_kl_msgmem_perm_cov (.*);
