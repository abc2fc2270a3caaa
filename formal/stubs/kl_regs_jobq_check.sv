`include "kl_defs.vh"

// Field checker cut away for the job queue proof. Its outputs are left
// undriven, so every check result and timing is allowed.
module kl_regs_jobq_check #(
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                    start,
    input wire [   `KL_TAG_W-1:0] start_tag,
    input wire [`KL_OPCODE_W-1:0] opcode,
    input wire [  `KL_SLOT_W-1:0] slot,
    input wire [  `KL_ITER_W-1:0] max_iter,
    input wire [   `KL_LEN_W-1:0] e,
    input wire [   `KL_LEN_W-1:0] k0,
    input wire [   `KL_LEN_W-1:0] s,
    input wire [   `KL_LEN_W-1:0] p,

    input wire [               `KL_SLOTS-1:0] prof_valid,
    input wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    input wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,

    output wire                    busy,
    output wire                    done,
    output wire [   `KL_TAG_W-1:0] done_tag,
    output wire [`KL_STATUS_W-1:0] done_status,
    output wire [   `KL_LEN_W-1:0] done_t
);
endmodule
