`include "kl_defs.vh"

module kl_vnp #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // edges in, column order within a column group
    input  wire                      vn_in_valid,
    input  wire                      vn_in_node_start,
    input  wire                      vn_in_node_end,
    input  wire [    `KL_VDEG_W-1:0] vn_in_edge,
    input  wire [    `KL_VDEG_W-1:0] vn_in_degree,
    input  wire                      vn_in_group,
    input  wire [    LANES*MSG_W-1:0] vn_in_msg,
    input  wire [LANES*`KL_CH_W-1:0] vn_in_ch,

    // variable-to-check messages and decisions out
    output wire                       vn_out_valid,
    output wire [     `KL_VDEG_W-1:0] vn_out_edge,
    output wire                       vn_out_group,
    output wire [     LANES*MSG_W-1:0] vn_out_msg,
    output wire                       vn_dec_valid,
    output wire                       vn_dec_group,
    output wire [LANES*`KL_SYM_W-1:0] vn_dec,

    // table lookups
    output wire [LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    input  wire [           LANES*MSG_W-1:0] vn_a_data,
    output wire [         LANES*2*MSG_W-1:0] vn_b_addr,
    input  wire [           LANES*MSG_W-1:0] vn_b_data,
    output wire [         LANES*2*MSG_W-1:0] vn_dec_addr,
    input  wire [      LANES*`KL_SYM_W-1:0] vn_dec_data,

    // activity
    output wire [LANE_CNT_W-1:0] vn_active_count,
    output wire                  busy
);

  `include "kl_params.vh"

endmodule
