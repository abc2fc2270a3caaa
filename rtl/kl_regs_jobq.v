`include "kl_defs.vh"

module kl_regs_jobq #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [   `KL_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [   `KL_AXIL_DW-1:0] s_axil_wdata,
    input  wire [ `KL_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [   `KL_AXIL_AW-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [   `KL_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire                      irq,

    // descriptor fetch
    output wire                  m_desc_rreq_valid,
    input  wire                  m_desc_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_desc_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_desc_rreq_beats,
    input  wire                  m_desc_rdata_valid,
    output wire                  m_desc_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_desc_rdata,
    input  wire                  m_desc_rdata_last,
    input  wire                  m_desc_rdata_err,

    // completion record write
    output wire                  m_cpl_wreq_valid,
    input  wire                  m_cpl_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    output wire                  m_cpl_wdata_valid,
    input  wire                  m_cpl_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_cpl_wdata,
    output wire [`KL_AXI_SW-1:0] m_cpl_wstrb,
    input  wire                  m_cpl_wdone_valid,
    input  wire                  m_cpl_wdone_err,

    // dispatch, the fields are shared by the three job ports
    output wire                   job_load_valid,
    input  wire                   job_load_ready,
    output wire                   job_enc_valid,
    input  wire                   job_enc_ready,
    output wire                   job_dec_valid,
    input  wire                   job_dec_ready,
    output wire [ `KL_TAG_W-1:0] job_tag,
    output wire [`KL_RING_W-1:0] job_ring,
    output wire [`KL_SLOT_W-1:0] job_slot,
    output wire                   job_harq_in,
    output wire                   job_harq_out,
    output wire [`KL_ITER_W-1:0] job_max_iter,
    output wire [ `KL_LEN_W-1:0] job_e,
    output wire [ `KL_LEN_W-1:0] job_k0,
    output wire [ `KL_LEN_W-1:0] job_s,
    output wire [ `KL_LEN_W-1:0] job_p,
    output wire [ `KL_LEN_W-1:0] job_t,
    output wire [`KL_ADDR_W-1:0] job_src,
    output wire [`KL_ADDR_W-1:0] job_dst,
    output wire [`KL_ADDR_W-1:0] job_harq_addr,

    // completions from the units
    input  wire                     load_done_valid,
    output wire                     load_done_ready,
    input  wire [    `KL_TAG_W-1:0] load_done_tag,
    input  wire [ `KL_STATUS_W-1:0] load_done_status,
    input  wire                     enc_done_valid,
    output wire                     enc_done_ready,
    input  wire [    `KL_TAG_W-1:0] enc_done_tag,
    input  wire [ `KL_STATUS_W-1:0] enc_done_status,
    input  wire                     dec_done_valid,
    output wire                     dec_done_ready,
    input  wire [    `KL_TAG_W-1:0] dec_done_tag,
    input  wire [ `KL_STATUS_W-1:0] dec_done_status,
    input  wire [   `KL_ITER_W-1:0] dec_done_iterations,
    input  wire [ `KL_WEIGHT_W-1:0] dec_done_weight,
    input  wire [    `KL_CRC_W-1:0] dec_done_crc,
    input  wire                     dec_done_crc_checked,
    input  wire                     dec_done_crc_ok,

    // profile slots
    input wire [             `KL_SLOTS-1:0] prof_valid,
    input wire [  `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input wire [ `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [    `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [   `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [   `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    input wire [ `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,

    // control and status
    output wire [`KL_RINGS-1:0] abort_ring,
    output wire                 halt,
    input  wire                 dma_idle,
    input  wire                 core_quiet,

    // activity
    input wire [LANE_CNT_W-1:0] cn_active_count,
    input wire [LANE_CNT_W-1:0] vn_active_count,
    input wire [LANE_CNT_W-1:0] syn_active_count,
    input wire                  table_load_pulse
);

  `include "kl_params.vh"

endmodule
