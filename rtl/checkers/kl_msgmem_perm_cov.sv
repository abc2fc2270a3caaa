// Cover points of the circulant sizes and shifts that reach the permutation
`include "kl_defs.vh"

module kl_msgmem_perm_cov (
    input logic clk,
    input logic rst_n,

    input logic                   s_step_valid,
    input logic                   s_step_ready,
    input logic [`KL_SHIFT_W-1:0] s_step_shift,
    input logic [    `KL_Z_W-1:0] s_step_z
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire step_take = s_step_valid && s_step_ready;

  c_z16_shift15 :
  cover property (step_take && s_step_z == 8'd16 && s_step_shift == 7'd15);
  c_z128 :
  cover property (step_take && s_step_z == 8'd128);
  c_z128_shift127 :
  cover property (step_take && s_step_z == 8'd128 && s_step_shift == 7'd127);

endmodule

bind kl_msgmem_perm kl_msgmem_perm_cov u_kl_msgmem_perm_cov (.*);
