`include "kl_defs.vh"

module kl_encoder #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5
) (
    input wire clk,
    input wire rst_n,

    // ENCODE jobs
    input  wire                     job_valid,
    output wire                     job_ready,
    input  wire [    `KL_TAG_W-1:0] job_tag,
    input  wire [   `KL_RING_W-1:0] job_ring,
    input  wire [   `KL_SLOT_W-1:0] job_slot,
    input  wire [    `KL_LEN_W-1:0] job_e,
    input  wire [    `KL_LEN_W-1:0] job_k0,
    input  wire [    `KL_LEN_W-1:0] job_s,
    input  wire [    `KL_LEN_W-1:0] job_p,
    input  wire [    `KL_LEN_W-1:0] job_t,
    input  wire [   `KL_ADDR_W-1:0] job_src,
    input  wire [   `KL_ADDR_W-1:0] job_dst,
    output wire                     done_valid,
    input  wire                     done_ready,
    output wire [    `KL_TAG_W-1:0] done_tag,
    output wire [ `KL_STATUS_W-1:0] done_status,
    input  wire [    `KL_RINGS-1:0] abort_ring,

    // profile records and list port B
    input  wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input  wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input  wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input  wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input  wire [    `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input  wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    output wire [              `KL_SLOT_W-1:0] list_b_slot,
    output wire [              `KL_CIRC_W-1:0] list_b_index,
    input  wire [         `KL_ROW_ENTRY_W-1:0] list_b_row_entry,
    input  wire [         `KL_COL_ENTRY_W-1:0] list_b_col_entry,

    // information read
    output wire                  m_enci_rreq_valid,
    input  wire                  m_enci_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_enci_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_enci_rreq_beats,
    input  wire                  m_enci_rdata_valid,
    output wire                  m_enci_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_enci_rdata,
    input  wire                  m_enci_rdata_last,
    input  wire                  m_enci_rdata_err,

    // transmission write
    output wire                  m_enco_wreq_valid,
    input  wire                  m_enco_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_enco_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_enco_wreq_beats,
    output wire                  m_enco_wdata_valid,
    input  wire                  m_enco_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_enco_wdata,
    output wire [`KL_AXI_SW-1:0] m_enco_wstrb,
    input  wire                  m_enco_wdone_valid,
    input  wire                  m_enco_wdone_err,

    output wire busy
);

  `include "kl_params.vh"

endmodule
