// Assertions for kl_frontend_rmatch
module kl_frontend_rmatch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       group_full,
    input logic [2:0] fill
);

  `include "kl_chk_start.svh"

  // The take counts read the group fill straight from its register, which
  // holds only while a full group has left it at zero.
  a_full_group_fill_zero :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      group_full |-> fill == 3'd0)
  else $error("kl_frontend_rmatch: full group with fill %0d", fill);

endmodule

bind kl_frontend_rmatch kl_frontend_rmatch_chk u_kl_frontend_rmatch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .group_full(group_full_reg),
    .fill      (fill_reg)
);
