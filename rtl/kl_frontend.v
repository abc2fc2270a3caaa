`include "kl_defs.vh"

module kl_frontend #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES)
) (
    input wire clk,
    input wire rst_n,

    // DECODE jobs
    input  wire                   job_valid,
    output wire                   job_ready,
    input  wire [ `KL_TAG_W-1:0] job_tag,
    input  wire [`KL_RING_W-1:0] job_ring,
    input  wire [`KL_SLOT_W-1:0] job_slot,
    input  wire                   job_harq_in,
    input  wire                   job_harq_out,
    input  wire [`KL_ITER_W-1:0] job_max_iter,
    input  wire [ `KL_LEN_W-1:0] job_e,
    input  wire [ `KL_LEN_W-1:0] job_k0,
    input  wire [ `KL_LEN_W-1:0] job_s,
    input  wire [ `KL_LEN_W-1:0] job_p,
    input  wire [ `KL_LEN_W-1:0] job_t,
    input  wire [`KL_ADDR_W-1:0] job_src,
    input  wire [`KL_ADDR_W-1:0] job_dst,
    input  wire [`KL_ADDR_W-1:0] job_harq_addr,
    input  wire [ `KL_RINGS-1:0] abort_ring,

    // profile records
    input wire [           `KL_SLOTS-1:0] prof_valid,
    input wire [           `KL_SLOTS-1:0] prof_busy,
    input wire [ `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input wire [`KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [   `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [  `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [  `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    input wire [  `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx,
    input wire [  `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx,

    // frontend image load
    output wire                    ft_req_valid,
    input  wire                    ft_req_ready,
    output wire [  `KL_SLOT_W-1:0] ft_req_slot,
    input  wire                    ft_word_valid,
    input  wire [`KL_FE_IDX_W-1:0] ft_word_index,
    input  wire [ `KL_TBL_DW-1:0] ft_word_data,
    input  wire                    ft_done,

    // sample read
    output wire                  m_smp_rreq_valid,
    input  wire                  m_smp_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_smp_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_smp_rreq_beats,
    input  wire                  m_smp_rdata_valid,
    output wire                  m_smp_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_smp_rdata,
    input  wire                  m_smp_rdata_last,
    input  wire                  m_smp_rdata_err,

    // HARQ read
    output wire                  m_hrd_rreq_valid,
    input  wire                  m_hrd_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_hrd_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_hrd_rreq_beats,
    input  wire                  m_hrd_rdata_valid,
    output wire                  m_hrd_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_hrd_rdata,
    input  wire                  m_hrd_rdata_last,
    input  wire                  m_hrd_rdata_err,

    // HARQ write
    output wire                  m_hwr_wreq_valid,
    input  wire                  m_hwr_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_hwr_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_hwr_wreq_beats,
    output wire                  m_hwr_wdata_valid,
    input  wire                  m_hwr_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_hwr_wdata,
    output wire [`KL_AXI_SW-1:0] m_hwr_wstrb,
    input  wire                  m_hwr_wdone_valid,
    input  wire                  m_hwr_wdone_err,

    // channel memory read port of the decoder, data one cycle after enable
    input  wire [         LANES-1:0] ch_rd_en,
    input  wire                      ch_rd_half,
    input  wire [  LANES*SYM_AW-1:0] ch_rd_addr,
    output wire [LANES*`KL_CH_W-1:0] ch_rd_data,

    // filled channel half to the decoder
    output wire                     fe_job_valid,
    input  wire                     fe_job_ready,
    output wire [    `KL_TAG_W-1:0] fe_job_tag,
    output wire [   `KL_RING_W-1:0] fe_job_ring,
    output wire [   `KL_SLOT_W-1:0] fe_job_slot,
    output wire [   `KL_ITER_W-1:0] fe_job_max_iter,
    output wire [    `KL_LEN_W-1:0] fe_job_s,
    output wire [   `KL_ADDR_W-1:0] fe_job_dst,
    output wire                     fe_job_half,
    output wire [ `KL_STATUS_W-1:0] fe_job_status,
    input  wire                     ch_release_valid,
    input  wire                     ch_release_half,

    output wire busy
);

  `include "kl_params.vh"

endmodule
