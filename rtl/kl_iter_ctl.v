`include "kl_defs.vh"

module kl_iter_ctl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer EDGE_AW = $clog2(EDGES / LANES)
) (
    input wire clk,
    input wire rst_n,

    // filled channel half from the frontend
    input  wire                     fe_job_valid,
    output wire                     fe_job_ready,
    input  wire [    `KL_TAG_W-1:0] fe_job_tag,
    input  wire [   `KL_RING_W-1:0] fe_job_ring,
    input  wire [   `KL_SLOT_W-1:0] fe_job_slot,
    input  wire [   `KL_ITER_W-1:0] fe_job_max_iter,
    input  wire [    `KL_LEN_W-1:0] fe_job_s,
    input  wire [   `KL_ADDR_W-1:0] fe_job_dst,
    input  wire                     fe_job_half,
    input  wire [ `KL_STATUS_W-1:0] fe_job_status,
    output wire                     ch_release_valid,
    output wire                     ch_release_half,
    input  wire [    `KL_RINGS-1:0] abort_ring,

    // profile records and list port A
    input  wire [               `KL_SLOTS-1:0] prof_valid,
    input  wire [               `KL_SLOTS-1:0] prof_busy,
    input  wire [     `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input  wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input  wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input  wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input  wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input  wire [    `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input  wire [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,
    output wire [              `KL_SLOT_W-1:0] list_a_slot,
    output wire [              `KL_CIRC_W-1:0] list_a_index,
    input  wire [         `KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    input  wire [         `KL_COL_ENTRY_W-1:0] list_a_col_entry,

    // lane table banks
    output wire                           tbl_sel_bank,
    output wire                           tbl_load_valid,
    input  wire                           tbl_load_ready,
    output wire                           tbl_load_bank,
    output wire [         `KL_SLOT_W-1:0] tbl_load_slot,
    output wire [          `KL_GEN_W-1:0] tbl_load_gen,
    output wire [        `KL_PHASE_W-1:0] tbl_load_phase,
    output wire                           tbl_load_cancel,
    input  wire                           tbl_load_done,
    input  wire [                    1:0] tbl_tag_valid,
    input  wire [       2*`KL_SLOT_W-1:0] tbl_tag_slot,
    input  wire [        2*`KL_GEN_W-1:0] tbl_tag_gen,
    input  wire [      2*`KL_PHASE_W-1:0] tbl_tag_phase,
    input  wire [                    1:0] tbl_loading,

    // step stream to kl_msgmem_perm, one circulant and one lane group a step
    output wire                     step_valid,
    input  wire                     step_ready,
    output wire [              1:0] step_kind,
    output wire                     step_first_pass,
    output wire                     step_syn,
    output wire                     step_half,
    output wire [      EDGE_AW-1:0] step_base,
    output wire [    `KL_COL_W-1:0] step_col,
    output wire [  `KL_SHIFT_W-1:0] step_shift,
    output wire [  `KL_LABEL_W-1:0] step_label,
    output wire [      `KL_Z_W-1:0] step_z,
    output wire [      `KL_Z_W-1:0] step_z0,
    output wire                     step_node_start,
    output wire                     step_node_end,
    output wire [    `KL_DEG_W-1:0] step_edge,
    output wire [    `KL_DEG_W-1:0] step_degree,
    input  wire                     mm_idle,

    // lanes
    output wire [`KL_GF_M_W-1:0] gf_m,
    input  wire                  cn_syn_valid,
    input  wire [     LANES-1:0] cn_syn_nonzero,

    // decoded job to kl_output
    output wire                     out_job_valid,
    input  wire                     out_job_ready,
    output wire [    `KL_TAG_W-1:0] out_job_tag,
    output wire [   `KL_RING_W-1:0] out_job_ring,
    output wire [   `KL_SLOT_W-1:0] out_job_slot,
    output wire [ `KL_STATUS_W-1:0] out_job_status,
    output wire [   `KL_ITER_W-1:0] out_job_iterations,
    output wire [ `KL_WEIGHT_W-1:0] out_job_weight,
    output wire [    `KL_LEN_W-1:0] out_job_s,
    output wire [   `KL_ADDR_W-1:0] out_job_dst,
    input  wire                     dec_release_valid,

    output wire busy
);

  `include "kl_params.vh"

endmodule
