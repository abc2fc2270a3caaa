`include "kl_defs.vh"

module kl_profile_tbl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5
) (
    input wire clk,
    input wire rst_n,

    // LOAD_PROFILE jobs
    input  wire                     job_valid,
    output wire                     job_ready,
    input  wire [    `KL_TAG_W-1:0] job_tag,
    input  wire [   `KL_RING_W-1:0] job_ring,
    input  wire [   `KL_SLOT_W-1:0] job_slot,
    input  wire [   `KL_ADDR_W-1:0] job_src,
    output wire                     done_valid,
    input  wire                     done_ready,
    output wire [    `KL_TAG_W-1:0] done_tag,
    output wire [ `KL_STATUS_W-1:0] done_status,
    input  wire [    `KL_RINGS-1:0] abort_ring,

    // profile image read
    output wire                  m_prof_rreq_valid,
    input  wire                  m_prof_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_prof_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_prof_rreq_beats,
    input  wire                  m_prof_rdata_valid,
    output wire                  m_prof_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_prof_rdata,
    input  wire                  m_prof_rdata_last,
    input  wire                  m_prof_rdata_err,

    // profile records, slot s in field s
    output wire [                `KL_SLOTS-1:0] prof_valid,
    output wire [                `KL_SLOTS-1:0] prof_busy,
    output wire [      `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    output wire [     `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    output wire [        `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    output wire [       `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    output wire [       `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    output wire [     `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    output wire [ `KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    output wire [     `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    output wire [       `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx,
    output wire [       `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx,
    output wire [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,

    // list port A (decoder), combinational
    input  wire [     `KL_SLOT_W-1:0] list_a_slot,
    input  wire [     `KL_CIRC_W-1:0] list_a_index,
    output wire [`KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    output wire [`KL_COL_ENTRY_W-1:0] list_a_col_entry,

    // list port B (encoder), combinational
    input  wire [     `KL_SLOT_W-1:0] list_b_slot,
    input  wire [     `KL_CIRC_W-1:0] list_b_index,
    output wire [`KL_ROW_ENTRY_W-1:0] list_b_row_entry,
    output wire [`KL_COL_ENTRY_W-1:0] list_b_col_entry,

    // phase image broadcast to the lane tables
    input  wire                    tl_req_valid,
    output wire                    tl_req_ready,
    input  wire [  `KL_SLOT_W-1:0] tl_req_slot,
    input  wire [ `KL_PHASE_W-1:0] tl_req_phase,
    input  wire                    tl_cancel,
    output wire                    tl_word_valid,
    output wire [`KL_PH_IDX_W-1:0] tl_word_index,
    output wire [ `KL_TBL_DW-1:0] tl_word_data,
    output wire                    tl_done,

    // frontend image to the frontend working tables
    input  wire                    ft_req_valid,
    output wire                    ft_req_ready,
    input  wire [  `KL_SLOT_W-1:0] ft_req_slot,
    output wire                    ft_word_valid,
    output wire [`KL_FE_IDX_W-1:0] ft_word_index,
    output wire [ `KL_TBL_DW-1:0] ft_word_data,
    output wire                    ft_done,

    output wire busy
);

  `include "kl_params.vh"

endmodule
