`include "kl_defs.vh"

module kl_output #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES)
) (
    input wire clk,
    input wire rst_n,

    // decoded job from kl_iter_ctl
    input  wire                     out_job_valid,
    output wire                     out_job_ready,
    input  wire [    `KL_TAG_W-1:0] out_job_tag,
    input  wire [   `KL_RING_W-1:0] out_job_ring,
    input  wire [   `KL_SLOT_W-1:0] out_job_slot,
    input  wire [ `KL_STATUS_W-1:0] out_job_status,
    input  wire [   `KL_ITER_W-1:0] out_job_iterations,
    input  wire [ `KL_WEIGHT_W-1:0] out_job_weight,
    input  wire [    `KL_LEN_W-1:0] out_job_s,
    input  wire [   `KL_ADDR_W-1:0] out_job_dst,
    input  wire [    `KL_RINGS-1:0] abort_ring,

    // decision memory, aligned words, data one cycle after enable
    output wire                       dec_rd_en,
    output wire [         SYM_AW-1:0] dec_rd_addr,
    input  wire [LANES*`KL_SYM_W-1:0] dec_rd_data,
    output wire                       dec_release_valid,

    // profile records
    input wire [   `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [      `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [     `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [     `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,

    // result write
    output wire                  m_res_wreq_valid,
    input  wire                  m_res_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_res_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_res_wreq_beats,
    output wire                  m_res_wdata_valid,
    input  wire                  m_res_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_res_wdata,
    output wire [`KL_AXI_SW-1:0] m_res_wstrb,
    input  wire                  m_res_wdone_valid,
    input  wire                  m_res_wdone_err,

    // completion to kl_regs_jobq
    output wire                     done_valid,
    input  wire                     done_ready,
    output wire [    `KL_TAG_W-1:0] done_tag,
    output wire [ `KL_STATUS_W-1:0] done_status,
    output wire [   `KL_ITER_W-1:0] done_iterations,
    output wire [ `KL_WEIGHT_W-1:0] done_weight,
    output wire [    `KL_CRC_W-1:0] done_crc,
    output wire                     done_crc_checked,
    output wire                     done_crc_ok,

    output wire busy
);

  `include "kl_params.vh"

endmodule
