`include "kl_defs.vh"

module kl_cnp #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire [`KL_GF_M_W-1:0] gf_m,

    // edges in, reverse edge order within a row group
    input  wire                       cn_in_valid,
    input  wire                       cn_in_first_pass,
    input  wire                       cn_in_table_en,
    input  wire                       cn_in_syn_en,
    input  wire                       cn_in_node_start,
    input  wire                       cn_in_node_end,
    input  wire [      `KL_DEG_W-1:0] cn_in_edge,
    input  wire [      `KL_DEG_W-1:0] cn_in_degree,
    input  wire                       cn_in_group,
    input  wire [    `KL_LABEL_W-1:0] cn_in_label,
    input  wire [ LANES*`KL_CH_W-1:0] cn_in_msg,
    input  wire [LANES*`KL_SYM_W-1:0] cn_in_dec,

    // check-to-variable messages out, forward edge order
    output wire                   cn_out_valid,
    output wire [  `KL_DEG_W-1:0] cn_out_edge,
    output wire                   cn_out_group,
    output wire [LANES*MSG_W-1:0] cn_out_msg,

    // syndrome of each row group, at its end
    output wire             cn_syn_valid,
    output wire [LANES-1:0] cn_syn_nonzero,

    // table lookups
    output wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_mul_addr,
    input  wire [              LANES*MSG_W-1:0] cn_mul_data,
    output wire [            LANES*6*MSG_W-1:0] cn_conv_addr,
    input  wire [            LANES*3*MSG_W-1:0] cn_conv_data,
    output wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_inv_addr,
    input  wire [              LANES*MSG_W-1:0] cn_inv_data,
    output wire [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    input  wire [              LANES*MSG_W-1:0] cn_ch2msg_data,

    // activity
    output wire [LANE_CNT_W-1:0] cn_active_count,
    output wire [LANE_CNT_W-1:0] syn_active_count,
    output wire                  busy
);

  `include "kl_params.vh"

endmodule
