// Assertions for kl_frontend_rmatch
`include "kl_defs.vh"

module kl_frontend_rmatch_chk #(
    parameter integer LEN_W = `KL_Z_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 generating,
    input logic                 group_full,
    input logic [          2:0] fill,
    input logic [`KL_LEN_W-1:0] left,
    input logic [          2:0] limit,
    input logic [    LEN_W-1:0] cur_end,
    input logic                 cur_ends
);

  `include "kl_chk_start.svh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  // The slot enables read the group fill straight from its register, which
  // holds only while a full group has left it at zero.
  a_full_group_fill_zero :
  assert property (group_full |-> fill == 3'd0)
  else $error("kl_frontend_rmatch: full group with fill %0d", fill);

  // the slot limit follows the symbols left
  a_limit_of_left :
  assert property (limit == ((left >= `KL_LEN_W'(3'd4)) ? 3'd4 : left[2:0]))
  else $error("kl_frontend_rmatch: limit %0d, %0d left", limit, left);

  // The flag that the current run ends within the group is decided a cycle
  // ahead, and it must match the run end written on the same edge.
  a_run_end_flag :
  assert property (generating && limit != 3'd0 |-> cur_ends == (cur_end <= LEN_W'(3'd4)))
  else $error("kl_frontend_rmatch: run end flag %0d, run end %0d", cur_ends, cur_end);

  // A group that takes a second cycle has used up its current run exactly at
  // the fill.
  a_second_cycle_run_end :
  assert property (generating && fill != 3'd0 |-> cur_ends && cur_end == LEN_W'(fill) && fill < limit)
  else $error("kl_frontend_rmatch: fill %0d, run end %0d, limit %0d", fill, cur_end, limit);

endmodule

bind kl_frontend_rmatch kl_frontend_rmatch_chk #(
    .LEN_W(LEN_W)
) u_kl_frontend_rmatch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .generating(state_reg == ST_READY),
    .group_full(group_full_reg),
    .fill      (fill_reg),
    .left      (left_reg),
    .limit     (limit_reg),
    .cur_end   (cur_end_reg),
    .cur_ends  (cur_ends_reg)
);
