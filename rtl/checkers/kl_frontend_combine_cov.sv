// Cover points of the channel half read-modify-write
`include "kl_defs.vh"

module kl_frontend_combine_cov (
    input logic clk,
    input logic rst_n,

    input logic       s_pos_valid,
    input logic       s_pos_ready,
    input logic [1:0] s_pos_last_rank,

    // internal state
    input logic [3:0] c_valid_reg,
    input logic [3:0] c_bypass_reg
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire group_take = s_pos_valid && s_pos_ready;

  // symbols of one group that share a bank go over several cycles
  c_group_three_in_bank :
  cover property (group_take && s_pos_last_rank == 2'd2);
  c_group_four_in_bank :
  cover property (group_take && s_pos_last_rank == 2'd3);
  c_symbol_forwarded :
  cover property ((c_valid_reg & c_bypass_reg) != '0);

endmodule

bind kl_frontend_combine kl_frontend_combine_cov u_kl_frontend_combine_cov (.*);
