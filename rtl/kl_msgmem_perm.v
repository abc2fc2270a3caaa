`include "kl_defs.vh"

module kl_msgmem_perm #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer EDGE_AW = $clog2(EDGES / LANES),
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES)
) (
    input wire clk,
    input wire rst_n,

    // step stream from kl_iter_ctl
    input  wire                    step_valid,
    output wire                    step_ready,
    input  wire [             1:0] step_kind,
    input  wire                    step_first_pass,
    input  wire                    step_syn,
    input  wire                    step_half,
    input  wire [     EDGE_AW-1:0] step_base,
    input  wire [   `KL_COL_W-1:0] step_col,
    input  wire [ `KL_SHIFT_W-1:0] step_shift,
    input  wire [ `KL_LABEL_W-1:0] step_label,
    input  wire [     `KL_Z_W-1:0] step_z,
    input  wire [     `KL_Z_W-1:0] step_z0,
    input  wire                    step_node_start,
    input  wire                    step_node_end,
    input  wire [   `KL_DEG_W-1:0] step_edge,
    input  wire [   `KL_DEG_W-1:0] step_degree,
    output wire                    mm_idle,

    // channel memory read port in kl_frontend
    output wire [         LANES-1:0] ch_rd_en,
    output wire                      ch_rd_half,
    output wire [  LANES*SYM_AW-1:0] ch_rd_addr,
    input  wire [LANES*`KL_CH_W-1:0] ch_rd_data,

    // check-node lanes
    output wire                       cn_in_valid,
    output wire                       cn_in_first_pass,
    output wire                       cn_in_table_en,
    output wire                       cn_in_syn_en,
    output wire                       cn_in_node_start,
    output wire                       cn_in_node_end,
    output wire [      `KL_DEG_W-1:0] cn_in_edge,
    output wire [      `KL_DEG_W-1:0] cn_in_degree,
    output wire                       cn_in_group,
    output wire [    `KL_LABEL_W-1:0] cn_in_label,
    output wire [ LANES*`KL_CH_W-1:0] cn_in_msg,
    output wire [LANES*`KL_SYM_W-1:0] cn_in_dec,
    input  wire                       cn_out_valid,
    input  wire [      `KL_DEG_W-1:0] cn_out_edge,
    input  wire                       cn_out_group,
    input  wire [     LANES*MSG_W-1:0] cn_out_msg,

    // variable-node lanes
    output wire                       vn_in_valid,
    output wire                       vn_in_node_start,
    output wire                       vn_in_node_end,
    output wire [     `KL_VDEG_W-1:0] vn_in_edge,
    output wire [     `KL_VDEG_W-1:0] vn_in_degree,
    output wire                       vn_in_group,
    output wire [     LANES*MSG_W-1:0] vn_in_msg,
    output wire [ LANES*`KL_CH_W-1:0] vn_in_ch,
    input  wire                       vn_out_valid,
    input  wire [     `KL_VDEG_W-1:0] vn_out_edge,
    input  wire                       vn_out_group,
    input  wire [     LANES*MSG_W-1:0] vn_out_msg,
    input  wire                       vn_dec_valid,
    input  wire                       vn_dec_group,
    input  wire [LANES*`KL_SYM_W-1:0] vn_dec,

    // decision read port of kl_output, aligned words, data one cycle after enable
    input  wire                       dec_rd_en,
    input  wire [         SYM_AW-1:0] dec_rd_addr,
    output wire [LANES*`KL_SYM_W-1:0] dec_rd_data
);

  `include "kl_params.vh"

endmodule
