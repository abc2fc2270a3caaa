`include "kl_defs.vh"

module kl_lane_tbl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5
) (
    input wire clk,
    input wire rst_n,

    // bank control from kl_iter_ctl
    input  wire                      sel_bank,
    input  wire                      load_valid,
    output wire                      load_ready,
    input  wire                      load_bank,
    input  wire [    `KL_SLOT_W-1:0] load_slot,
    input  wire [     `KL_GEN_W-1:0] load_gen,
    input  wire [   `KL_PHASE_W-1:0] load_phase,
    input  wire                      load_cancel,
    output wire                      load_done,
    output wire [               1:0] tag_valid,
    output wire [  2*`KL_SLOT_W-1:0] tag_slot,
    output wire [   2*`KL_GEN_W-1:0] tag_gen,
    output wire [ 2*`KL_PHASE_W-1:0] tag_phase,
    output wire [               1:0] loading,
    input  wire [     `KL_SLOTS-1:0] prof_busy,
    output wire                      load_pulse,

    // phase image broadcast from kl_profile_tbl
    output wire                    tl_req_valid,
    input  wire                    tl_req_ready,
    output wire [  `KL_SLOT_W-1:0] tl_req_slot,
    output wire [ `KL_PHASE_W-1:0] tl_req_phase,
    output wire                    tl_cancel,
    input  wire                    tl_word_valid,
    input  wire [`KL_PH_IDX_W-1:0] tl_word_index,
    input  wire [ `KL_TBL_DW-1:0] tl_word_data,
    input  wire                    tl_done,

    // check-node lookups, lane i on port i mod 2 of pair i / 2, active bank
    input  wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_mul_addr,
    output wire [              LANES*MSG_W-1:0] cn_mul_data,
    input  wire [            LANES*6*MSG_W-1:0] cn_conv_addr,
    output wire [            LANES*3*MSG_W-1:0] cn_conv_data,
    input  wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_inv_addr,
    output wire [              LANES*MSG_W-1:0] cn_inv_data,
    input  wire [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    output wire [              LANES*MSG_W-1:0] cn_ch2msg_data,

    // variable-node lookups
    input  wire [LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    output wire [           LANES*MSG_W-1:0] vn_a_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_b_addr,
    output wire [           LANES*MSG_W-1:0] vn_b_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_dec_addr,
    output wire [      LANES*`KL_SYM_W-1:0] vn_dec_data
);

  `include "kl_params.vh"

endmodule
