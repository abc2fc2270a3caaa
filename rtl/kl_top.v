`include "kl_defs.vh"

// Kladno-LDPC top level. Wiring only: the job side (registers, DMA, profile
// store, frontend, encoder, output) and the lookup-table decoder core.
module kl_top #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // register port
    input  wire [ `KL_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [ `KL_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`KL_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [ `KL_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [ `KL_AXIL_DW-1:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // memory port
    output wire [`KL_AXI_IDW-1:0] m_axi_awid,
    output wire [ `KL_ADDR_W-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire                   m_axi_awlock,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [ `KL_AXI_DW-1:0] m_axi_wdata,
    output wire [ `KL_AXI_SW-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [`KL_AXI_IDW-1:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    output wire [`KL_AXI_IDW-1:0] m_axi_arid,
    output wire [ `KL_ADDR_W-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire                   m_axi_arlock,
    output wire [            3:0] m_axi_arcache,
    output wire [            2:0] m_axi_arprot,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    input  wire [`KL_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `KL_AXI_DW-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    output wire irq
);

  `include "kl_params.vh"

  // The arithmetic reduces by the five polynomials up to GF(64), and wide
  // fields need 6-bit messages, so any other build stops here.
  generate
    if (!(GF_M_MAX == 4 || (GF_M_MAX == 6 && MSG_W == 6))) begin : g_gf_m_max_illegal
      kl_build_gf_m_max_is_4_or_6_with_msg_w_6 u_stop ();
    end
  endgenerate

  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer SYM_AW = $clog2(`KL_N_MAX / LANES);
  localparam integer EDGE_AW = $clog2(EDGES / LANES);

  // DMA client ports
  wire [                `KL_RD_CLIENTS-1:0] rreq_valid;
  wire [                `KL_RD_CLIENTS-1:0] rreq_ready;
  wire [    `KL_RD_CLIENTS*`KL_ADDR_W-1:0] rreq_addr;
  wire [     `KL_RD_CLIENTS*`KL_LEN_W-1:0] rreq_beats;
  wire [                `KL_RD_CLIENTS-1:0] rdata_valid;
  wire [                `KL_RD_CLIENTS-1:0] rdata_ready;
  wire [                    `KL_AXI_DW-1:0] rdata;
  wire                                      rdata_last;
  wire                                      rdata_err;
  wire [                `KL_WR_CLIENTS-1:0] wreq_valid;
  wire [                `KL_WR_CLIENTS-1:0] wreq_ready;
  wire [    `KL_WR_CLIENTS*`KL_ADDR_W-1:0] wreq_addr;
  wire [     `KL_WR_CLIENTS*`KL_LEN_W-1:0] wreq_beats;
  wire [                `KL_WR_CLIENTS-1:0] wdata_valid;
  wire [                `KL_WR_CLIENTS-1:0] wdata_ready;
  wire [   `KL_WR_CLIENTS*`KL_AXI_DW-1:0] wdata;
  wire [   `KL_WR_CLIENTS*`KL_AXI_SW-1:0] wstrb;
  wire [                `KL_WR_CLIENTS-1:0] wdone_valid;
  wire                                      wdone_err;
  wire                                      halt;
  wire                                      dma_idle;

  // dispatch
  wire                   job_load_valid;
  wire                   job_load_ready;
  wire                   job_enc_valid;
  wire                   job_enc_ready;
  wire                   job_dec_valid;
  wire                   job_dec_ready;
  wire [ `KL_TAG_W-1:0] job_tag;
  wire [`KL_RING_W-1:0] job_ring;
  wire [`KL_SLOT_W-1:0] job_slot;
  wire                   job_harq_in;
  wire                   job_harq_out;
  wire [`KL_ITER_W-1:0] job_max_iter;
  wire [ `KL_LEN_W-1:0] job_e;
  wire [ `KL_LEN_W-1:0] job_k0;
  wire [ `KL_LEN_W-1:0] job_s;
  wire [ `KL_LEN_W-1:0] job_p;
  wire [ `KL_LEN_W-1:0] job_t;
  wire [`KL_ADDR_W-1:0] job_src;
  wire [`KL_ADDR_W-1:0] job_dst;
  wire [`KL_ADDR_W-1:0] job_harq_addr;
  wire [ `KL_RINGS-1:0] abort_ring;

  // completions
  wire                     load_done_valid;
  wire                     load_done_ready;
  wire [    `KL_TAG_W-1:0] load_done_tag;
  wire [ `KL_STATUS_W-1:0] load_done_status;
  wire                     enc_done_valid;
  wire                     enc_done_ready;
  wire [    `KL_TAG_W-1:0] enc_done_tag;
  wire [ `KL_STATUS_W-1:0] enc_done_status;
  wire                     dec_done_valid;
  wire                     dec_done_ready;
  wire [    `KL_TAG_W-1:0] dec_done_tag;
  wire [ `KL_STATUS_W-1:0] dec_done_status;
  wire [   `KL_ITER_W-1:0] dec_done_iterations;
  wire [ `KL_WEIGHT_W-1:0] dec_done_weight;
  wire [    `KL_CRC_W-1:0] dec_done_crc;
  wire                     dec_done_crc_checked;
  wire                     dec_done_crc_ok;

  // profile records
  wire [                 `KL_SLOTS-1:0] prof_valid;
  wire [                 `KL_SLOTS-1:0] prof_layered;
  wire [                 `KL_SLOTS-1:0] prof_busy;
  wire [       `KL_SLOTS*`KL_GEN_W-1:0] prof_gen;
  wire [      `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m;
  wire [         `KL_SLOTS*`KL_Z_W-1:0] prof_z;
  wire [        `KL_SLOTS*`KL_MB_W-1:0] prof_mb;
  wire [        `KL_SLOTS*`KL_NB_W-1:0] prof_nb;
  wire [      `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc;
  wire [  `KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc;
  wire [      `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct;
  wire [        `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx;
  wire [        `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx;
  wire [ `KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start;
  wire [            `KL_SLOT_W-1:0] list_a_slot;
  wire [            `KL_CIRC_W-1:0] list_a_index;
  wire [       `KL_ROW_ENTRY_W-1:0] list_a_row_entry;
  wire [       `KL_COL_ENTRY_W-1:0] list_a_col_entry;
  wire [            `KL_SLOT_W-1:0] list_b_slot;
  wire [            `KL_CIRC_W-1:0] list_b_index;
  wire [       `KL_ROW_ENTRY_W-1:0] list_b_row_entry;

  // table broadcasts
  wire                    tl_req_valid;
  wire                    tl_req_ready;
  wire [  `KL_SLOT_W-1:0] tl_req_slot;
  wire [ `KL_PHASE_W-1:0] tl_req_phase;
  wire                    tl_req_set;
  wire                    tl_cancel;
  wire                    tl_word_valid;
  wire [`KL_PH_IDX_W-1:0] tl_word_index;
  wire [ `KL_TBL_DW-1:0] tl_word_data;
  wire                    tl_done;
  wire                    ft_req_valid;
  wire                    ft_req_ready;
  wire [  `KL_SLOT_W-1:0] ft_req_slot;
  wire                    ft_word_valid;
  wire [`KL_FE_IDX_W-1:0] ft_word_index;
  wire [ `KL_TBL_DW-1:0] ft_word_data;
  wire                    ft_done;

  // channel memory and decoder handover
  wire [         LANES-1:0] ch_rd_en;
  wire                      ch_rd_half;
  wire [  LANES*SYM_AW-1:0] ch_rd_addr;
  wire [LANES*`KL_CH_W-1:0] ch_rd_data;
  wire                      fe_job_valid;
  wire                      fe_job_ready;
  wire [     `KL_TAG_W-1:0] fe_job_tag;
  wire [    `KL_RING_W-1:0] fe_job_ring;
  wire [    `KL_SLOT_W-1:0] fe_job_slot;
  wire [    `KL_ITER_W-1:0] fe_job_max_iter;
  wire [     `KL_LEN_W-1:0] fe_job_s;
  wire [    `KL_ADDR_W-1:0] fe_job_dst;
  wire                      fe_job_half;
  wire [  `KL_STATUS_W-1:0] fe_job_status;
  wire                      ch_release_valid;
  wire                      ch_release_half;

  // lane table control
  wire [                   1:0] tbl_sel_bank;
  wire                          tbl_load_valid;
  wire                          tbl_load_ready;
  wire                          tbl_load_set;
  wire                          tbl_load_bank;
  wire [        `KL_SLOT_W-1:0] tbl_load_slot;
  wire [         `KL_GEN_W-1:0] tbl_load_gen;
  wire [       `KL_PHASE_W-1:0] tbl_load_phase;
  wire                          tbl_load_cancel;
  wire                          tbl_load_done;
  wire [                   3:0] tbl_tag_valid;
  wire [      4*`KL_SLOT_W-1:0] tbl_tag_slot;
  wire [       4*`KL_GEN_W-1:0] tbl_tag_gen;
  wire [     4*`KL_PHASE_W-1:0] tbl_tag_phase;
  wire [                   3:0] tbl_loading;
  wire                          table_load_pulse;
  wire                          table_wait;

  // step stream
  wire                    step_valid;
  wire                    step_ready;
  wire [             1:0] step_kind;
  wire                    step_first_pass;
  wire                    step_syn;
  wire                    step_half;
  wire [     EDGE_AW-1:0] step_base;
  wire                    step_read_a;
  wire                    step_read_b;
  wire [     EDGE_AW-1:0] step_base_a;
  wire [     EDGE_AW-1:0] step_base_b;
  wire [   `KL_COL_W-1:0] step_col;
  wire [ `KL_SHIFT_W-1:0] step_shift;
  wire [ GF_M_MAX-1:0] step_label;
  wire [     `KL_Z_W-1:0] step_z;
  wire [     `KL_Z_W-1:0] step_z0;
  wire                    step_node_start;
  wire                    step_node_end;
  wire [   `KL_DEG_W-1:0] step_edge;
  wire [   `KL_DEG_W-1:0] step_degree;
  wire                    mm_idle;

  // lanes
  wire [       `KL_GF_M_W-1:0] gf_m;
  wire                         cn_in_valid;
  wire                         cn_in_first_pass;
  wire                         cn_in_table_en;
  wire                         cn_in_syn_en;
  wire                         cn_in_node_start;
  wire                         cn_in_node_end;
  wire [        `KL_DEG_W-1:0] cn_in_edge;
  wire [        `KL_DEG_W-1:0] cn_in_degree;
  wire                         cn_in_group;
  wire [      GF_M_MAX-1:0] cn_in_label;
  wire [   LANES*`KL_CH_W-1:0] cn_in_msg;
  wire [  LANES*GF_M_MAX-1:0] cn_in_dec;
  wire                         cn_in_layered;
  wire                         cn_out_valid;
  wire [        `KL_DEG_W-1:0] cn_out_edge;
  wire                         cn_out_group;
  wire [      LANES*MSG_W-1:0] cn_out_msg;
  wire                         cn_out_layered;
  wire [  LANES*GF_M_MAX-1:0] cn_out_dec;
  wire                         cn_out_changed;
  wire                         cn_syn_valid;
  wire [            LANES-1:0] cn_syn_nonzero;
  wire                         vn_in_valid;
  wire                         vn_in_node_start;
  wire                         vn_in_node_end;
  wire [       `KL_VDEG_W-1:0] vn_in_edge;
  wire [       `KL_VDEG_W-1:0] vn_in_degree;
  wire                         vn_in_group;
  wire [      LANES*MSG_W-1:0] vn_in_msg;
  wire [   LANES*`KL_CH_W-1:0] vn_in_ch;
  wire                         vn_in_layered;
  wire                         vn_in_read_a;
  wire                         vn_in_read_b;
  wire [      LANES*MSG_W-1:0] vn_in_msg_b;
  wire [      LANES*MSG_W-1:0] vn_v2c;
  wire                         vn_out_valid;
  wire [       `KL_VDEG_W-1:0] vn_out_edge;
  wire                         vn_out_group;
  wire [      LANES*MSG_W-1:0] vn_out_msg;
  wire                         vn_dec_valid;
  wire                         vn_dec_group;
  wire [  LANES*GF_M_MAX-1:0] vn_dec;
  wire [LANE_CNT_W-1:0] cn_active_count;
  wire [LANE_CNT_W-1:0] vn_active_count;
  wire [LANE_CNT_W-1:0] syn_active_count;

  // table lookups
  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr;
  wire [              LANES*MSG_W-1:0] cn_mul_data;
  wire [            LANES*6*MSG_W-1:0] cn_conv_addr;
  wire [            LANES*3*MSG_W-1:0] cn_conv_data;
  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr;
  wire [              LANES*MSG_W-1:0] cn_inv_data;
  wire [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr;
  wire [              LANES*MSG_W-1:0] cn_ch2msg_data;
  wire [   LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr;
  wire [              LANES*MSG_W-1:0] vn_a_data;
  wire [            LANES*2*MSG_W-1:0] vn_b_addr;
  wire [              LANES*MSG_W-1:0] vn_b_data;
  wire [            LANES*2*MSG_W-1:0] vn_dec_addr;
  wire [         LANES*GF_M_MAX-1:0] vn_dec_data;
  wire                                 cn_vdec_en;
  wire [            LANES*2*MSG_W-1:0] cn_vdec_addr;

  // decoded job and decision memory
  wire                       out_job_valid;
  wire                       out_job_ready;
  wire [      `KL_TAG_W-1:0] out_job_tag;
  wire [     `KL_RING_W-1:0] out_job_ring;
  wire [     `KL_SLOT_W-1:0] out_job_slot;
  wire [   `KL_STATUS_W-1:0] out_job_status;
  wire [     `KL_ITER_W-1:0] out_job_iterations;
  wire [   `KL_WEIGHT_W-1:0] out_job_weight;
  wire [      `KL_LEN_W-1:0] out_job_s;
  wire [     `KL_ADDR_W-1:0] out_job_dst;
  wire                       dec_rd_en;
  wire [         SYM_AW-1:0] dec_rd_addr;
  wire [LANES*GF_M_MAX-1:0] dec_rd_data;
  wire                       dec_release_valid;

  // unit idle flags
  wire profile_busy;
  wire frontend_busy;
  wire encoder_busy;
  wire iter_busy;
  wire cnp_busy;
  wire vnp_busy;
  wire output_busy;
  wire core_quiet;

  assign core_quiet = ~(profile_busy | frontend_busy | encoder_busy | iter_busy | cnp_busy |
                        vnp_busy | output_busy);

  // Every unit takes the registered reset. The port rst_n reaches only this
  // register and the AXI valid and ready flops of the register and memory
  // ports, so no output depends on it through logic.
  wire unit_rst_n;

  kl_reset_reg u_reset_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(unit_rst_n)
  );

  kl_regs_jobq #(
      .LANES   (LANES),
      .EDGES   (EDGES),
      .MSG_W   (MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_regs_jobq (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .bus_rst_n             (rst_n),
      .test_en               (test_en),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .m_desc_rreq_valid     (rreq_valid[`KL_RD_DESC]),
      .m_desc_rreq_ready     (rreq_ready[`KL_RD_DESC]),
      .m_desc_rreq_addr      (rreq_addr[`KL_RD_DESC*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_desc_rreq_beats     (rreq_beats[`KL_RD_DESC*`KL_LEN_W+:`KL_LEN_W]),
      .m_desc_rdata_valid    (rdata_valid[`KL_RD_DESC]),
      .m_desc_rdata_ready    (rdata_ready[`KL_RD_DESC]),
      .m_desc_rdata          (rdata),
      .m_desc_rdata_last     (rdata_last),
      .m_desc_rdata_err      (rdata_err),
      .m_cpl_wreq_valid      (wreq_valid[`KL_WR_CPL]),
      .m_cpl_wreq_ready      (wreq_ready[`KL_WR_CPL]),
      .m_cpl_wreq_addr       (wreq_addr[`KL_WR_CPL*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_cpl_wreq_beats      (wreq_beats[`KL_WR_CPL*`KL_LEN_W+:`KL_LEN_W]),
      .m_cpl_wdata_valid     (wdata_valid[`KL_WR_CPL]),
      .m_cpl_wdata_ready     (wdata_ready[`KL_WR_CPL]),
      .m_cpl_wdata           (wdata[`KL_WR_CPL*`KL_AXI_DW+:`KL_AXI_DW]),
      .m_cpl_wstrb           (wstrb[`KL_WR_CPL*`KL_AXI_SW+:`KL_AXI_SW]),
      .m_cpl_wdone_valid     (wdone_valid[`KL_WR_CPL]),
      .m_cpl_wdone_err       (wdone_err),
      .m_job_load_valid      (job_load_valid),
      .m_job_load_ready      (job_load_ready),
      .m_job_enc_valid       (job_enc_valid),
      .m_job_enc_ready       (job_enc_ready),
      .m_job_dec_valid       (job_dec_valid),
      .m_job_dec_ready       (job_dec_ready),
      .m_job_tag             (job_tag),
      .m_job_ring            (job_ring),
      .m_job_slot            (job_slot),
      .m_job_harq_in         (job_harq_in),
      .m_job_harq_out        (job_harq_out),
      .m_job_max_iter        (job_max_iter),
      .m_job_e               (job_e),
      .m_job_k0              (job_k0),
      .m_job_s               (job_s),
      .m_job_p               (job_p),
      .m_job_t               (job_t),
      .m_job_src             (job_src),
      .m_job_dst             (job_dst),
      .m_job_harq_addr       (job_harq_addr),
      .s_load_done_valid     (load_done_valid),
      .s_load_done_ready     (load_done_ready),
      .s_load_done_tag       (load_done_tag),
      .s_load_done_status    (load_done_status),
      .s_enc_done_valid      (enc_done_valid),
      .s_enc_done_ready      (enc_done_ready),
      .s_enc_done_tag        (enc_done_tag),
      .s_enc_done_status     (enc_done_status),
      .s_dec_done_valid      (dec_done_valid),
      .s_dec_done_ready      (dec_done_ready),
      .s_dec_done_tag        (dec_done_tag),
      .s_dec_done_status     (dec_done_status),
      .s_dec_done_iterations (dec_done_iterations),
      .s_dec_done_weight     (dec_done_weight),
      .s_dec_done_crc        (dec_done_crc),
      .s_dec_done_crc_checked(dec_done_crc_checked),
      .s_dec_done_crc_ok     (dec_done_crc_ok),
      .prof_valid            (prof_valid),
      .prof_gen              (prof_gen),
      .prof_gf_m             (prof_gf_m),
      .prof_z                (prof_z),
      .prof_mb               (prof_mb),
      .prof_nb               (prof_nb),
      .prof_crc              (prof_crc),
      .prof_punct            (prof_punct),
      .abort_ring            (abort_ring),
      .halt                  (halt),
      .dma_idle              (dma_idle),
      .core_quiet            (core_quiet),
      .cn_active_count       (cn_active_count),
      .vn_active_count       (vn_active_count),
      .syn_active_count      (syn_active_count),
      .table_load_pulse      (table_load_pulse),
      .table_wait_pulse      (table_wait)
  );

  kl_dma #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_dma (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .bus_rst_n    (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rreq_valid (rreq_valid),
      .s_rreq_ready (rreq_ready),
      .s_rreq_addr  (rreq_addr),
      .s_rreq_beats (rreq_beats),
      .s_rdata_valid(rdata_valid),
      .s_rdata_ready(rdata_ready),
      .s_rdata      (rdata),
      .s_rdata_last (rdata_last),
      .s_rdata_err  (rdata_err),
      .s_wreq_valid (wreq_valid),
      .s_wreq_ready (wreq_ready),
      .s_wreq_addr  (wreq_addr),
      .s_wreq_beats (wreq_beats),
      .s_wdata_valid(wdata_valid),
      .s_wdata_ready(wdata_ready),
      .s_wdata      (wdata),
      .s_wstrb      (wstrb),
      .s_wdone_valid(wdone_valid),
      .s_wdone_err  (wdone_err),
      .halt         (halt),
      .idle         (dma_idle)
  );

  kl_profile_tbl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_profile_tbl (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .test_en           (test_en),
      .s_job_valid       (job_load_valid),
      .s_job_ready       (job_load_ready),
      .s_job_tag         (job_tag),
      .s_job_ring        (job_ring),
      .s_job_slot        (job_slot),
      .s_job_src         (job_src),
      .m_done_valid      (load_done_valid),
      .m_done_ready      (load_done_ready),
      .m_done_tag        (load_done_tag),
      .m_done_status     (load_done_status),
      .abort_ring        (abort_ring),
      .m_prof_rreq_valid (rreq_valid[`KL_RD_PROFILE]),
      .m_prof_rreq_ready (rreq_ready[`KL_RD_PROFILE]),
      .m_prof_rreq_addr  (rreq_addr[`KL_RD_PROFILE*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_prof_rreq_beats (rreq_beats[`KL_RD_PROFILE*`KL_LEN_W+:`KL_LEN_W]),
      .m_prof_rdata_valid(rdata_valid[`KL_RD_PROFILE]),
      .m_prof_rdata_ready(rdata_ready[`KL_RD_PROFILE]),
      .m_prof_rdata      (rdata),
      .m_prof_rdata_last (rdata_last),
      .m_prof_rdata_err  (rdata_err),
      .prof_valid        (prof_valid),
      .prof_layered      (prof_layered),
      .prof_busy         (prof_busy),
      .prof_gen          (prof_gen),
      .prof_gf_m         (prof_gf_m),
      .prof_z            (prof_z),
      .prof_mb           (prof_mb),
      .prof_nb           (prof_nb),
      .prof_ncirc        (prof_ncirc),
      .prof_crc          (prof_crc),
      .prof_punct        (prof_punct),
      .prof_erase_idx    (prof_erase_idx),
      .prof_zero_idx     (prof_zero_idx),
      .prof_phase_start  (prof_phase_start),
      .list_a_slot       (list_a_slot),
      .list_a_index      (list_a_index),
      .list_a_row_entry  (list_a_row_entry),
      .list_a_col_entry  (list_a_col_entry),
      .list_b_slot       (list_b_slot),
      .list_b_index      (list_b_index),
      .list_b_row_entry  (list_b_row_entry),
      .s_tl_req_valid    (tl_req_valid),
      .s_tl_req_ready    (tl_req_ready),
      .s_tl_req_slot     (tl_req_slot),
      .s_tl_req_phase    (tl_req_phase),
      .s_tl_req_set      (tl_req_set),
      .s_tl_cancel       (tl_cancel),
      .s_tl_word_valid   (tl_word_valid),
      .s_tl_word_index   (tl_word_index),
      .s_tl_word_data    (tl_word_data),
      .s_tl_done         (tl_done),
      .s_ft_req_valid    (ft_req_valid),
      .s_ft_req_ready    (ft_req_ready),
      .s_ft_req_slot     (ft_req_slot),
      .s_ft_word_valid   (ft_word_valid),
      .s_ft_word_index   (ft_word_index),
      .s_ft_word_data    (ft_word_data),
      .s_ft_done         (ft_done),
      .busy              (profile_busy)
  );

  kl_frontend #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_frontend (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .test_en          (test_en),
      .s_job_valid      (job_dec_valid),
      .s_job_ready      (job_dec_ready),
      .s_job_tag        (job_tag),
      .s_job_ring       (job_ring),
      .s_job_slot       (job_slot),
      .s_job_harq_in    (job_harq_in),
      .s_job_harq_out   (job_harq_out),
      .s_job_max_iter   (job_max_iter),
      .s_job_e          (job_e),
      .s_job_k0         (job_k0),
      .s_job_s          (job_s),
      .s_job_p          (job_p),
      .s_job_t          (job_t),
      .s_job_src        (job_src),
      .s_job_dst        (job_dst),
      .s_job_harq_addr  (job_harq_addr),
      .abort_ring       (abort_ring),
      .prof_valid       (prof_valid),
      .prof_busy        (prof_busy),
      .prof_gen         (prof_gen),
      .prof_gf_m        (prof_gf_m),
      .prof_z           (prof_z),
      .prof_mb          (prof_mb),
      .prof_nb          (prof_nb),
      .prof_punct       (prof_punct),
      .prof_erase_idx   (prof_erase_idx),
      .prof_zero_idx    (prof_zero_idx),
      .m_ft_req_valid   (ft_req_valid),
      .m_ft_req_ready   (ft_req_ready),
      .m_ft_req_slot    (ft_req_slot),
      .m_ft_word_valid  (ft_word_valid),
      .m_ft_word_index  (ft_word_index),
      .m_ft_word_data   (ft_word_data),
      .m_ft_done        (ft_done),
      .m_smp_rreq_valid (rreq_valid[`KL_RD_SAMPLE]),
      .m_smp_rreq_ready (rreq_ready[`KL_RD_SAMPLE]),
      .m_smp_rreq_addr  (rreq_addr[`KL_RD_SAMPLE*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_smp_rreq_beats (rreq_beats[`KL_RD_SAMPLE*`KL_LEN_W+:`KL_LEN_W]),
      .m_smp_rdata_valid(rdata_valid[`KL_RD_SAMPLE]),
      .m_smp_rdata_ready(rdata_ready[`KL_RD_SAMPLE]),
      .m_smp_rdata      (rdata),
      .m_smp_rdata_last (rdata_last),
      .m_smp_rdata_err  (rdata_err),
      .m_hrd_rreq_valid (rreq_valid[`KL_RD_HARQ]),
      .m_hrd_rreq_ready (rreq_ready[`KL_RD_HARQ]),
      .m_hrd_rreq_addr  (rreq_addr[`KL_RD_HARQ*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_hrd_rreq_beats (rreq_beats[`KL_RD_HARQ*`KL_LEN_W+:`KL_LEN_W]),
      .m_hrd_rdata_valid(rdata_valid[`KL_RD_HARQ]),
      .m_hrd_rdata_ready(rdata_ready[`KL_RD_HARQ]),
      .m_hrd_rdata      (rdata),
      .m_hrd_rdata_last (rdata_last),
      .m_hrd_rdata_err  (rdata_err),
      .m_hwr_wreq_valid (wreq_valid[`KL_WR_HARQ]),
      .m_hwr_wreq_ready (wreq_ready[`KL_WR_HARQ]),
      .m_hwr_wreq_addr  (wreq_addr[`KL_WR_HARQ*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_hwr_wreq_beats (wreq_beats[`KL_WR_HARQ*`KL_LEN_W+:`KL_LEN_W]),
      .m_hwr_wdata_valid(wdata_valid[`KL_WR_HARQ]),
      .m_hwr_wdata_ready(wdata_ready[`KL_WR_HARQ]),
      .m_hwr_wdata      (wdata[`KL_WR_HARQ*`KL_AXI_DW+:`KL_AXI_DW]),
      .m_hwr_wstrb      (wstrb[`KL_WR_HARQ*`KL_AXI_SW+:`KL_AXI_SW]),
      .m_hwr_wdone_valid(wdone_valid[`KL_WR_HARQ]),
      .m_hwr_wdone_err  (wdone_err),
      .ch_rd_en         (ch_rd_en),
      .ch_rd_half       (ch_rd_half),
      .ch_rd_addr       (ch_rd_addr),
      .ch_rd_data       (ch_rd_data),
      .m_fe_job_valid   (fe_job_valid),
      .m_fe_job_ready   (fe_job_ready),
      .m_fe_job_tag     (fe_job_tag),
      .m_fe_job_ring    (fe_job_ring),
      .m_fe_job_slot    (fe_job_slot),
      .m_fe_job_max_iter(fe_job_max_iter),
      .m_fe_job_s       (fe_job_s),
      .m_fe_job_dst     (fe_job_dst),
      .m_fe_job_half    (fe_job_half),
      .m_fe_job_status  (fe_job_status),
      .ch_release_valid (ch_release_valid),
      .ch_release_half  (ch_release_half),
      .busy             (frontend_busy)
  );

  kl_encoder #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_encoder (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .test_en           (test_en),
      .s_job_valid       (job_enc_valid),
      .s_job_ready       (job_enc_ready),
      .s_job_tag         (job_tag),
      .s_job_ring        (job_ring),
      .s_job_slot        (job_slot),
      .s_job_e           (job_e),
      .s_job_k0          (job_k0),
      .s_job_s           (job_s),
      .s_job_p           (job_p),
      .s_job_t           (job_t),
      .s_job_src         (job_src),
      .s_job_dst         (job_dst),
      .m_done_valid      (enc_done_valid),
      .m_done_ready      (enc_done_ready),
      .m_done_tag        (enc_done_tag),
      .m_done_status     (enc_done_status),
      .abort_ring        (abort_ring),
      .prof_gf_m         (prof_gf_m),
      .prof_z            (prof_z),
      .prof_mb           (prof_mb),
      .prof_nb           (prof_nb),
      .prof_ncirc        (prof_ncirc),
      .prof_punct        (prof_punct),
      .list_b_slot       (list_b_slot),
      .list_b_index      (list_b_index),
      .list_b_row_entry  (list_b_row_entry),
      .m_enci_rreq_valid (rreq_valid[`KL_RD_ENC]),
      .m_enci_rreq_ready (rreq_ready[`KL_RD_ENC]),
      .m_enci_rreq_addr  (rreq_addr[`KL_RD_ENC*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_enci_rreq_beats (rreq_beats[`KL_RD_ENC*`KL_LEN_W+:`KL_LEN_W]),
      .m_enci_rdata_valid(rdata_valid[`KL_RD_ENC]),
      .m_enci_rdata_ready(rdata_ready[`KL_RD_ENC]),
      .m_enci_rdata      (rdata),
      .m_enci_rdata_last (rdata_last),
      .m_enci_rdata_err  (rdata_err),
      .m_enco_wreq_valid (wreq_valid[`KL_WR_ENC]),
      .m_enco_wreq_ready (wreq_ready[`KL_WR_ENC]),
      .m_enco_wreq_addr  (wreq_addr[`KL_WR_ENC*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_enco_wreq_beats (wreq_beats[`KL_WR_ENC*`KL_LEN_W+:`KL_LEN_W]),
      .m_enco_wdata_valid(wdata_valid[`KL_WR_ENC]),
      .m_enco_wdata_ready(wdata_ready[`KL_WR_ENC]),
      .m_enco_wdata      (wdata[`KL_WR_ENC*`KL_AXI_DW+:`KL_AXI_DW]),
      .m_enco_wstrb      (wstrb[`KL_WR_ENC*`KL_AXI_SW+:`KL_AXI_SW]),
      .m_enco_wdone_valid(wdone_valid[`KL_WR_ENC]),
      .m_enco_wdone_err  (wdone_err),
      .busy              (encoder_busy)
  );

  kl_iter_ctl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_iter_ctl (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .test_en             (test_en),
      .s_fe_job_valid      (fe_job_valid),
      .s_fe_job_ready      (fe_job_ready),
      .s_fe_job_tag        (fe_job_tag),
      .s_fe_job_ring       (fe_job_ring),
      .s_fe_job_slot       (fe_job_slot),
      .s_fe_job_max_iter   (fe_job_max_iter),
      .s_fe_job_s          (fe_job_s),
      .s_fe_job_dst        (fe_job_dst),
      .s_fe_job_half       (fe_job_half),
      .s_fe_job_status     (fe_job_status),
      .ch_release_valid    (ch_release_valid),
      .ch_release_half     (ch_release_half),
      .abort_ring          (abort_ring),
      .prof_valid          (prof_valid),
      .prof_layered        (prof_layered),
      .prof_busy           (prof_busy),
      .prof_gen            (prof_gen),
      .prof_gf_m           (prof_gf_m),
      .prof_z              (prof_z),
      .prof_mb             (prof_mb),
      .prof_nb             (prof_nb),
      .prof_ncirc          (prof_ncirc),
      .prof_phase_start    (prof_phase_start),
      .list_a_slot         (list_a_slot),
      .list_a_index        (list_a_index),
      .list_a_row_entry    (list_a_row_entry),
      .list_a_col_entry    (list_a_col_entry),
      .tbl_sel_bank        (tbl_sel_bank),
      .m_tbl_load_valid    (tbl_load_valid),
      .m_tbl_load_ready    (tbl_load_ready),
      .m_tbl_load_set      (tbl_load_set),
      .m_tbl_load_bank     (tbl_load_bank),
      .m_tbl_load_slot     (tbl_load_slot),
      .m_tbl_load_gen      (tbl_load_gen),
      .m_tbl_load_phase    (tbl_load_phase),
      .m_tbl_load_cancel   (tbl_load_cancel),
      .m_tbl_load_done     (tbl_load_done),
      .tbl_tag_valid       (tbl_tag_valid),
      .tbl_tag_slot        (tbl_tag_slot),
      .tbl_tag_gen         (tbl_tag_gen),
      .tbl_tag_phase       (tbl_tag_phase),
      .tbl_loading         (tbl_loading),
      .m_step_valid        (step_valid),
      .m_step_ready        (step_ready),
      .m_step_kind         (step_kind),
      .m_step_first_pass   (step_first_pass),
      .m_step_syn          (step_syn),
      .m_step_half         (step_half),
      .m_step_base         (step_base),
      .m_step_read_a       (step_read_a),
      .m_step_read_b       (step_read_b),
      .m_step_base_a       (step_base_a),
      .m_step_base_b       (step_base_b),
      .m_step_col          (step_col),
      .m_step_shift        (step_shift),
      .m_step_label        (step_label),
      .m_step_z            (step_z),
      .m_step_z0           (step_z0),
      .m_step_node_start   (step_node_start),
      .m_step_node_end     (step_node_end),
      .m_step_edge         (step_edge),
      .m_step_degree       (step_degree),
      .mm_idle             (mm_idle),
      .gf_m                (gf_m),
      .cn_syn_valid        (cn_syn_valid),
      .cn_syn_nonzero      (cn_syn_nonzero),
      .cn_out_valid        (cn_out_valid),
      .cn_out_changed      (cn_out_changed),
      .table_wait          (table_wait),
      .m_out_job_valid     (out_job_valid),
      .m_out_job_ready     (out_job_ready),
      .m_out_job_tag       (out_job_tag),
      .m_out_job_ring      (out_job_ring),
      .m_out_job_slot      (out_job_slot),
      .m_out_job_status    (out_job_status),
      .m_out_job_iterations(out_job_iterations),
      .m_out_job_weight    (out_job_weight),
      .m_out_job_s         (out_job_s),
      .m_out_job_dst       (out_job_dst),
      .dec_release_valid   (dec_release_valid),
      .busy                (iter_busy)
  );

  kl_msgmem_perm #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_msgmem_perm (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .test_en          (test_en),
      .s_step_valid     (step_valid),
      .s_step_ready     (step_ready),
      .s_step_kind      (step_kind),
      .s_step_first_pass(step_first_pass),
      .s_step_syn       (step_syn),
      .s_step_half      (step_half),
      .s_step_base      (step_base),
      .s_step_read_a    (step_read_a),
      .s_step_read_b    (step_read_b),
      .s_step_base_a    (step_base_a),
      .s_step_base_b    (step_base_b),
      .s_step_col       (step_col),
      .s_step_shift     (step_shift),
      .s_step_label     (step_label),
      .s_step_z         (step_z),
      .s_step_z0        (step_z0),
      .s_step_node_start(step_node_start),
      .s_step_node_end  (step_node_end),
      .s_step_edge      (step_edge),
      .s_step_degree    (step_degree),
      .mm_idle          (mm_idle),
      .ch_rd_en         (ch_rd_en),
      .ch_rd_half       (ch_rd_half),
      .ch_rd_addr       (ch_rd_addr),
      .ch_rd_data       (ch_rd_data),
      .cn_in_valid      (cn_in_valid),
      .cn_in_first_pass (cn_in_first_pass),
      .cn_in_table_en   (cn_in_table_en),
      .cn_in_syn_en     (cn_in_syn_en),
      .cn_in_node_start (cn_in_node_start),
      .cn_in_node_end   (cn_in_node_end),
      .cn_in_edge       (cn_in_edge),
      .cn_in_degree     (cn_in_degree),
      .cn_in_group      (cn_in_group),
      .cn_in_label      (cn_in_label),
      .cn_in_msg        (cn_in_msg),
      .cn_in_dec        (cn_in_dec),
      .cn_in_layered    (cn_in_layered),
      .cn_out_valid     (cn_out_valid),
      .cn_out_edge      (cn_out_edge),
      .cn_out_group     (cn_out_group),
      .cn_out_msg       (cn_out_msg),
      .cn_out_layered   (cn_out_layered),
      .cn_out_dec       (cn_out_dec),
      .vn_in_valid      (vn_in_valid),
      .vn_in_node_start (vn_in_node_start),
      .vn_in_node_end   (vn_in_node_end),
      .vn_in_edge       (vn_in_edge),
      .vn_in_degree     (vn_in_degree),
      .vn_in_group      (vn_in_group),
      .vn_in_msg        (vn_in_msg),
      .vn_in_ch         (vn_in_ch),
      .vn_in_layered    (vn_in_layered),
      .vn_in_read_a     (vn_in_read_a),
      .vn_in_read_b     (vn_in_read_b),
      .vn_in_msg_b      (vn_in_msg_b),
      .vn_out_valid     (vn_out_valid),
      .vn_out_edge      (vn_out_edge),
      .vn_out_group     (vn_out_group),
      .vn_out_msg       (vn_out_msg),
      .vn_dec_valid     (vn_dec_valid),
      .vn_dec_group     (vn_dec_group),
      .vn_dec           (vn_dec),
      .dec_rd_en        (dec_rd_en),
      .dec_rd_addr      (dec_rd_addr),
      .dec_rd_data      (dec_rd_data)
  );

  kl_lane_tbl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_lane_tbl (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .test_en        (test_en),
      .sel_bank       (tbl_sel_bank),
      .s_load_valid   (tbl_load_valid),
      .s_load_ready   (tbl_load_ready),
      .s_load_set     (tbl_load_set),
      .s_load_bank    (tbl_load_bank),
      .s_load_slot    (tbl_load_slot),
      .s_load_gen     (tbl_load_gen),
      .s_load_phase   (tbl_load_phase),
      .s_load_cancel  (tbl_load_cancel),
      .s_load_done    (tbl_load_done),
      .tag_valid      (tbl_tag_valid),
      .tag_slot       (tbl_tag_slot),
      .tag_gen        (tbl_tag_gen),
      .tag_phase      (tbl_tag_phase),
      .loading        (tbl_loading),
      .prof_busy      (prof_busy),
      .load_pulse     (table_load_pulse),
      .m_tl_req_valid (tl_req_valid),
      .m_tl_req_ready (tl_req_ready),
      .m_tl_req_slot  (tl_req_slot),
      .m_tl_req_phase (tl_req_phase),
      .m_tl_req_set   (tl_req_set),
      .m_tl_cancel    (tl_cancel),
      .m_tl_word_valid(tl_word_valid),
      .m_tl_word_index(tl_word_index),
      .m_tl_word_data (tl_word_data),
      .m_tl_done      (tl_done),
      .cn_mul_addr    (cn_mul_addr),
      .cn_mul_data    (cn_mul_data),
      .cn_conv_addr   (cn_conv_addr),
      .cn_conv_data   (cn_conv_data),
      .cn_inv_addr    (cn_inv_addr),
      .cn_inv_data    (cn_inv_data),
      .cn_ch2msg_addr (cn_ch2msg_addr),
      .cn_ch2msg_data (cn_ch2msg_data),
      .vn_a_addr      (vn_a_addr),
      .vn_a_data      (vn_a_data),
      .vn_b_addr      (vn_b_addr),
      .vn_b_data      (vn_b_data),
      .vn_dec_addr    (vn_dec_addr),
      .vn_dec_data    (vn_dec_data)
  );

  kl_cnp #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_cnp (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .test_en         (test_en),
      .gf_m            (gf_m),
      .cn_in_valid     (cn_in_valid),
      .cn_in_first_pass(cn_in_first_pass),
      .cn_in_table_en  (cn_in_table_en),
      .cn_in_syn_en    (cn_in_syn_en),
      .cn_in_node_start(cn_in_node_start),
      .cn_in_node_end  (cn_in_node_end),
      .cn_in_edge      (cn_in_edge),
      .cn_in_degree    (cn_in_degree),
      .cn_in_group     (cn_in_group),
      .cn_in_label     (cn_in_label),
      .cn_in_msg       (cn_in_msg),
      .cn_in_dec       (cn_in_dec),
      .cn_in_layered   (cn_in_layered),
      .cn_in_v2c       (vn_v2c),
      .cn_out_valid    (cn_out_valid),
      .cn_out_edge     (cn_out_edge),
      .cn_out_group    (cn_out_group),
      .cn_out_msg      (cn_out_msg),
      .cn_out_layered  (cn_out_layered),
      .cn_out_dec      (cn_out_dec),
      .cn_out_changed  (cn_out_changed),
      .cn_syn_valid    (cn_syn_valid),
      .cn_syn_nonzero  (cn_syn_nonzero),
      .cn_mul_addr     (cn_mul_addr),
      .cn_mul_data     (cn_mul_data),
      .cn_conv_addr    (cn_conv_addr),
      .cn_conv_data    (cn_conv_data),
      .cn_inv_addr     (cn_inv_addr),
      .cn_inv_data     (cn_inv_data),
      .cn_ch2msg_addr  (cn_ch2msg_addr),
      .cn_ch2msg_data  (cn_ch2msg_data),
      .cn_vdec_en      (cn_vdec_en),
      .cn_vdec_addr    (cn_vdec_addr),
      .vn_dec_data     (vn_dec_data),
      .cn_active_count (cn_active_count),
      .syn_active_count(syn_active_count),
      .busy            (cnp_busy)
  );

  kl_vnp #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_vnp (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .vn_in_valid     (vn_in_valid),
      .vn_in_node_start(vn_in_node_start),
      .vn_in_node_end  (vn_in_node_end),
      .vn_in_edge      (vn_in_edge),
      .vn_in_degree    (vn_in_degree),
      .vn_in_group     (vn_in_group),
      .vn_in_msg       (vn_in_msg),
      .vn_in_ch        (vn_in_ch),
      .vn_in_layered   (vn_in_layered),
      .vn_in_read_a    (vn_in_read_a),
      .vn_in_read_b    (vn_in_read_b),
      .vn_in_msg_b     (vn_in_msg_b),
      .vn_v2c          (vn_v2c),
      .cn_vdec_en      (cn_vdec_en),
      .cn_vdec_addr    (cn_vdec_addr),
      .vn_out_valid    (vn_out_valid),
      .vn_out_edge     (vn_out_edge),
      .vn_out_group    (vn_out_group),
      .vn_out_msg      (vn_out_msg),
      .vn_dec_valid    (vn_dec_valid),
      .vn_dec_group    (vn_dec_group),
      .vn_dec          (vn_dec),
      .vn_a_addr       (vn_a_addr),
      .vn_a_data       (vn_a_data),
      .vn_b_addr       (vn_b_addr),
      .vn_b_data       (vn_b_data),
      .vn_dec_addr     (vn_dec_addr),
      .vn_dec_data     (vn_dec_data),
      .vn_active_count (vn_active_count),
      .busy            (vnp_busy)
  );

  kl_output #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_output (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .s_out_job_valid     (out_job_valid),
      .s_out_job_ready     (out_job_ready),
      .s_out_job_tag       (out_job_tag),
      .s_out_job_ring      (out_job_ring),
      .s_out_job_slot      (out_job_slot),
      .s_out_job_status    (out_job_status),
      .s_out_job_iterations(out_job_iterations),
      .s_out_job_weight    (out_job_weight),
      .s_out_job_s         (out_job_s),
      .s_out_job_dst       (out_job_dst),
      .abort_ring          (abort_ring),
      .dec_rd_en           (dec_rd_en),
      .dec_rd_addr         (dec_rd_addr),
      .dec_rd_data         (dec_rd_data),
      .dec_release_valid   (dec_release_valid),
      .prof_gf_m           (prof_gf_m),
      .prof_z              (prof_z),
      .prof_mb             (prof_mb),
      .prof_nb             (prof_nb),
      .prof_crc            (prof_crc),
      .m_res_wreq_valid    (wreq_valid[`KL_WR_RESULT]),
      .m_res_wreq_ready    (wreq_ready[`KL_WR_RESULT]),
      .m_res_wreq_addr     (wreq_addr[`KL_WR_RESULT*`KL_ADDR_W+:`KL_ADDR_W]),
      .m_res_wreq_beats    (wreq_beats[`KL_WR_RESULT*`KL_LEN_W+:`KL_LEN_W]),
      .m_res_wdata_valid   (wdata_valid[`KL_WR_RESULT]),
      .m_res_wdata_ready   (wdata_ready[`KL_WR_RESULT]),
      .m_res_wdata         (wdata[`KL_WR_RESULT*`KL_AXI_DW+:`KL_AXI_DW]),
      .m_res_wstrb         (wstrb[`KL_WR_RESULT*`KL_AXI_SW+:`KL_AXI_SW]),
      .m_res_wdone_valid   (wdone_valid[`KL_WR_RESULT]),
      .m_res_wdone_err     (wdone_err),
      .m_done_valid        (dec_done_valid),
      .m_done_ready        (dec_done_ready),
      .m_done_tag          (dec_done_tag),
      .m_done_status       (dec_done_status),
      .m_done_iterations   (dec_done_iterations),
      .m_done_weight       (dec_done_weight),
      .m_done_crc          (dec_done_crc),
      .m_done_crc_checked  (dec_done_crc_checked),
      .m_done_crc_ok       (dec_done_crc_ok),
      .busy                (output_busy)
  );

endmodule
