// Layered steps between the variable-node and the check-node lanes
module kl_lanes_chk (
    input logic clk,
    input logic rst_n,
    input logic vn_v2c_valid,
    input logic cn_in_valid,
    input logic cn_in_layered
);

  `include "kl_chk_start.svh"

  // The check-node lanes take v2c in the cycle kl_vnp presents it, so the step
  // must reach the check-node bus exactly then.
  a_v2c_meets_step :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_v2c_valid == (cn_in_valid && cn_in_layered))
  else $error("kl_lanes: v2c valid %0d beside a layered check-node edge %0d", vn_v2c_valid,
              cn_in_valid && cn_in_layered);

endmodule

bind kl_top kl_lanes_chk u_kl_lanes_chk (
    .clk          (clk),
    .rst_n        (unit_rst_n),
    .vn_v2c_valid (u_vnp.v2c_valid_reg),
    .cn_in_valid  (u_cnp.cn_in_valid),
    .cn_in_layered(u_cnp.cn_in_layered)
);
