// Register enables of one check-node lane: a datapath register holds its value
// in every cycle in which its enable is low.
`include "kl_defs.vh"

module kl_cnp_lane_chk #(
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 in_msg_en,
    input wire [ `KL_CH_W-1:0] in_msg_reg,
    input wire                 in_dec_en,
    input wire [GF_M_MAX-1:0] in_dec_reg,
    input wire                 y_en,
    input wire [    MSG_W-1:0] y_reg,
    input wire                 t_en,
    input wire [    MSG_W-1:0] t_reg,
    input wire                 chain_en,
    input wire [    MSG_W-1:0] backward_reg,
    input wire                 read_en,
    input wire [    MSG_W-1:0] read_t_reg,
    input wire [    MSG_W-1:0] read_b_reg,
    input wire                 forward_en,
    input wire [    MSG_W-1:0] forward_reg,
    input wire                 combine_en,
    input wire [    MSG_W-1:0] combine_reg,
    input wire                 out_en,
    input wire [    MSG_W-1:0] out_reg,
    input wire                 syn_en,
    input wire [GF_M_MAX-1:0] syn_reg,
    input wire                 used_read_en,
    input wire [    MSG_W-1:0] used_msg_reg,
    input wire [GF_M_MAX-1:0] used_dec_reg,
    input wire                 late_en,
    input wire [    MSG_W-1:0] late_msg_reg,
    input wire [GF_M_MAX-1:0] new_dec_reg,
    input wire [GF_M_MAX-1:0] old_dec_reg
);

  `include "kl_chk_start.svh"

  // registers hold without their enables
  a_in_msg_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !in_msg_en |=> $stable(in_msg_reg))
  else $error("kl_cnp_lane: input message changed without its enable");

  a_in_dec_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !in_dec_en |=> $stable(in_dec_reg))
  else $error("kl_cnp_lane: input decision changed without its enable");

  a_y_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !y_en |=> $stable(y_reg))
  else $error("kl_cnp_lane: y changed without its enable");

  a_t_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !t_en |=> $stable(t_reg))
  else $error("kl_cnp_lane: t changed without its enable");

  a_backward_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !chain_en |=> $stable(backward_reg))
  else $error("kl_cnp_lane: backward chain changed without its enable");

  a_read_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !read_en |=> $stable(read_t_reg) && $stable(read_b_reg))
  else $error("kl_cnp_lane: store read changed without its enable");

  a_forward_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !forward_en |=> $stable(forward_reg))
  else $error("kl_cnp_lane: forward chain changed without its enable");

  a_combine_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !combine_en |=> $stable(combine_reg))
  else $error("kl_cnp_lane: combine changed without its enable");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !out_en |=> $stable(out_reg))
  else $error("kl_cnp_lane: output changed without its enable");

  a_syn_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !syn_en |=> $stable(syn_reg))
  else $error("kl_cnp_lane: syndrome changed without its enable");

  a_used_read_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !used_read_en |=> $stable(used_msg_reg) && $stable(used_dec_reg))
  else $error("kl_cnp_lane: layered store read changed without its enable");

  a_late_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !late_en |=> $stable(late_msg_reg) && $stable(new_dec_reg) && $stable(old_dec_reg))
  else $error("kl_cnp_lane: decision stage changed without its enable");

endmodule

bind kl_cnp_lane kl_cnp_lane_chk #(
    .MSG_W(MSG_W),
    .GF_M_MAX(GF_M_MAX)
) u_kl_cnp_lane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_msg_en   (in_msg_en),
    .in_msg_reg  (in_msg_reg),
    .in_dec_en   (in_dec_en),
    .in_dec_reg  (in_dec_reg),
    .y_en        (y_en),
    .y_reg       (y_reg),
    .t_en        (t_en),
    .t_reg       (t_reg),
    .chain_en    (chain_en),
    .backward_reg(backward_reg),
    .read_en     (read_en),
    .read_t_reg  (read_t_reg),
    .read_b_reg  (read_b_reg),
    .forward_en  (forward_en),
    .forward_reg (forward_reg),
    .combine_en  (combine_en),
    .combine_reg (combine_reg),
    .out_en      (out_en),
    .out_reg     (out_reg),
    .syn_en      (syn_en),
    .syn_reg     (syn_reg),
    .used_read_en(used_read_en),
    .used_msg_reg(used_msg_reg),
    .used_dec_reg(used_dec_reg),
    .late_en     (late_en),
    .late_msg_reg(late_msg_reg),
    .new_dec_reg (new_dec_reg),
    .old_dec_reg (old_dec_reg)
);
