// Cover points of the circulant sizes, shifts and layered steps that reach the permutation
`include "kl_defs.vh"

module kl_msgmem_perm_cov (
    input logic clk,
    input logic rst_n,

    input logic                   s_step_valid,
    input logic                   s_step_ready,
    input logic [            1:0] s_step_kind,
    input logic                   s_step_read_a,
    input logic                   s_step_read_b,
    input logic                   vn_in_valid,
    input logic                   vn_in_layered,
    input logic                   cn_in_valid,
    input logic                   cn_in_layered,
    input logic [`KL_SHIFT_W-1:0] s_step_shift,
    input logic [    `KL_Z_W-1:0] s_step_z
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire step_take = s_step_valid && s_step_ready;
  wire layer_take = step_take && s_step_kind == 2'd3;

  c_z16_shift15 :
  cover property (step_take && s_step_z == 8'd16 && s_step_shift == 7'd15);
  c_z128 :
  cover property (step_take && s_step_z == 8'd128);
  c_z128_shift127 :
  cover property (step_take && s_step_z == 8'd128 && s_step_shift == 7'd127);

  // layered steps by the other edges they read
  c_layer_read_none :
  cover property (layer_take && !s_step_read_a && !s_step_read_b);
  c_layer_read_a :
  cover property (layer_take && s_step_read_a && !s_step_read_b);
  c_layer_read_b :
  cover property (layer_take && !s_step_read_a && s_step_read_b);
  c_layer_read_both :
  cover property (layer_take && s_step_read_a && s_step_read_b);
  c_layer_both_rotated :
  cover property (layer_take && s_step_shift[3:0] != 4'd0 && s_step_read_a && s_step_read_b);
  c_layer_both_buses :
  cover property (vn_in_valid && vn_in_layered && cn_in_valid && cn_in_layered);

endmodule

bind kl_msgmem_perm kl_msgmem_perm_cov u_kl_msgmem_perm_cov (.*);
