`include "kl_defs.vh"

// Synthesis only: the lanes and one lane table copy, so the lookups time register to register
module kl_syn_lanes #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4,
    parameter integer LANE_CNT_W = $clog2(LANES + 1)
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  test_en,
    input wire [`KL_GF_M_W-1:0] gf_m,

    // check-node edges from kl_iter_ctl
    input  wire                      cn_in_valid,
    input  wire                      cn_in_first_pass,
    input  wire                      cn_in_table_en,
    input  wire                      cn_in_syn_en,
    input  wire                      cn_in_node_start,
    input  wire                      cn_in_node_end,
    input  wire [     `KL_DEG_W-1:0] cn_in_edge,
    input  wire [     `KL_DEG_W-1:0] cn_in_degree,
    input  wire                      cn_in_group,
    input  wire [      GF_M_MAX-1:0] cn_in_label,
    input  wire [LANES*`KL_CH_W-1:0] cn_in_msg,
    input  wire [LANES*GF_M_MAX-1:0] cn_in_dec,
    input  wire                      cn_in_layered,
    output wire                      cn_out_valid,
    output wire [     `KL_DEG_W-1:0] cn_out_edge,
    output wire                      cn_out_group,
    output wire [   LANES*MSG_W-1:0] cn_out_msg,
    output wire                      cn_out_layered,
    output wire [LANES*GF_M_MAX-1:0] cn_out_dec,
    output wire                      cn_out_changed,
    output wire                      cn_syn_valid,
    output wire [         LANES-1:0] cn_syn_nonzero,
    output wire [    LANE_CNT_W-1:0] cn_active_count,
    output wire [    LANE_CNT_W-1:0] syn_active_count,
    output wire                      cnp_busy,

    // variable-node edges from kl_iter_ctl
    input  wire                      vn_in_valid,
    input  wire                      vn_in_node_start,
    input  wire                      vn_in_node_end,
    input  wire [    `KL_VDEG_W-1:0] vn_in_edge,
    input  wire [    `KL_VDEG_W-1:0] vn_in_degree,
    input  wire                      vn_in_group,
    input  wire [   LANES*MSG_W-1:0] vn_in_msg,
    input  wire [LANES*`KL_CH_W-1:0] vn_in_ch,
    input  wire                      vn_in_layered,
    input  wire                      vn_in_read_a,
    input  wire                      vn_in_read_b,
    input  wire [   LANES*MSG_W-1:0] vn_in_msg_b,
    output wire                      vn_out_valid,
    output wire [    `KL_VDEG_W-1:0] vn_out_edge,
    output wire                      vn_out_group,
    output wire [   LANES*MSG_W-1:0] vn_out_msg,
    output wire                      vn_dec_valid,
    output wire                      vn_dec_group,
    output wire [LANES*GF_M_MAX-1:0] vn_dec,
    output wire [    LANE_CNT_W-1:0] vn_active_count,
    output wire                      vnp_busy,

    // lane table control from kl_iter_ctl
    input  wire [              1:0] sel_bank,
    input  wire                     s_load_valid,
    output wire                     s_load_ready,
    input  wire                     s_load_set,
    input  wire                     s_load_bank,
    input  wire [   `KL_SLOT_W-1:0] s_load_slot,
    input  wire [    `KL_GEN_W-1:0] s_load_gen,
    input  wire [  `KL_PHASE_W-1:0] s_load_phase,
    input  wire                     s_load_cancel,
    output wire                     s_load_done,
    output wire [              3:0] tag_valid,
    output wire [ 4*`KL_SLOT_W-1:0] tag_slot,
    output wire [  4*`KL_GEN_W-1:0] tag_gen,
    output wire [4*`KL_PHASE_W-1:0] tag_phase,
    output wire [              3:0] loading,
    input  wire [    `KL_SLOTS-1:0] prof_busy,
    output wire                     load_pulse,

    // phase image broadcast from kl_profile_tbl
    output wire                    m_tl_req_valid,
    input  wire                    m_tl_req_ready,
    output wire [  `KL_SLOT_W-1:0] m_tl_req_slot,
    output wire [ `KL_PHASE_W-1:0] m_tl_req_phase,
    output wire                    m_tl_req_set,
    output wire                    m_tl_cancel,
    input  wire                    m_tl_word_valid,
    input  wire [`KL_PH_IDX_W-1:0] m_tl_word_index,
    input  wire [  `KL_TBL_DW-1:0] m_tl_word_data,
    input  wire                    m_tl_done,

    // lookups of the lanes that the other copies serve
    output wire [(LANES-2)*(GF_M_MAX+MSG_W)-1:0] other_cn_mul_addr,
    input  wire [           (LANES-2)*MSG_W-1:0] other_cn_mul_data,
    output wire [         (LANES-2)*6*MSG_W-1:0] other_cn_conv_addr,
    input  wire [         (LANES-2)*3*MSG_W-1:0] other_cn_conv_data,
    output wire [(LANES-2)*(GF_M_MAX+MSG_W)-1:0] other_cn_inv_addr,
    input  wire [           (LANES-2)*MSG_W-1:0] other_cn_inv_data,
    output wire [        (LANES-2)*`KL_CH_W-1:0] other_cn_ch2msg_addr,
    input  wire [           (LANES-2)*MSG_W-1:0] other_cn_ch2msg_data,
    output wire [(LANES-2)*(`KL_CH_W+MSG_W)-1:0] other_vn_a_addr,
    input  wire [           (LANES-2)*MSG_W-1:0] other_vn_a_data,
    output wire [         (LANES-2)*2*MSG_W-1:0] other_vn_b_addr,
    input  wire [           (LANES-2)*MSG_W-1:0] other_vn_b_data,
    output wire [         (LANES-2)*2*MSG_W-1:0] other_vn_dec_addr,
    input  wire [        (LANES-2)*GF_M_MAX-1:0] other_vn_dec_data
);

  localparam integer MUL_AW = GF_M_MAX + MSG_W;
  localparam integer VNA_AW = `KL_CH_W + MSG_W;

  // lookups of every lane
  wire [  LANES*MUL_AW-1:0] cn_mul_addr;
  wire [   LANES*MSG_W-1:0] cn_mul_data;
  wire [ LANES*6*MSG_W-1:0] cn_conv_addr;
  wire [ LANES*3*MSG_W-1:0] cn_conv_data;
  wire [  LANES*MUL_AW-1:0] cn_inv_addr;
  wire [   LANES*MSG_W-1:0] cn_inv_data;
  wire [LANES*`KL_CH_W-1:0] cn_ch2msg_addr;
  wire [   LANES*MSG_W-1:0] cn_ch2msg_data;
  wire [  LANES*VNA_AW-1:0] vn_a_addr;
  wire [   LANES*MSG_W-1:0] vn_a_data;
  wire [ LANES*2*MSG_W-1:0] vn_b_addr;
  wire [   LANES*MSG_W-1:0] vn_b_data;
  wire [ LANES*2*MSG_W-1:0] vn_dec_addr;
  wire [LANES*GF_M_MAX-1:0] vn_dec_data;

  // Lanes 0 and 1 read the one copy below, as in kl_top. Built for two lanes,
  // kl_lane_tbl holds exactly one copy with its own load registers.
  kl_lane_tbl #(
      .LANES(2),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_lane_tbl (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .sel_bank       (sel_bank),
      .s_load_valid   (s_load_valid),
      .s_load_ready   (s_load_ready),
      .s_load_set     (s_load_set),
      .s_load_bank    (s_load_bank),
      .s_load_slot    (s_load_slot),
      .s_load_gen     (s_load_gen),
      .s_load_phase   (s_load_phase),
      .s_load_cancel  (s_load_cancel),
      .s_load_done    (s_load_done),
      .tag_valid      (tag_valid),
      .tag_slot       (tag_slot),
      .tag_gen        (tag_gen),
      .tag_phase      (tag_phase),
      .loading        (loading),
      .prof_busy      (prof_busy),
      .load_pulse     (load_pulse),
      .m_tl_req_valid (m_tl_req_valid),
      .m_tl_req_ready (m_tl_req_ready),
      .m_tl_req_slot  (m_tl_req_slot),
      .m_tl_req_phase (m_tl_req_phase),
      .m_tl_req_set   (m_tl_req_set),
      .m_tl_cancel    (m_tl_cancel),
      .m_tl_word_valid(m_tl_word_valid),
      .m_tl_word_index(m_tl_word_index),
      .m_tl_word_data (m_tl_word_data),
      .m_tl_done      (m_tl_done),
      .cn_mul_addr    (cn_mul_addr[0+:2*MUL_AW]),
      .cn_mul_data    (cn_mul_data[0+:2*MSG_W]),
      .cn_conv_addr   (cn_conv_addr[0+:12*MSG_W]),
      .cn_conv_data   (cn_conv_data[0+:6*MSG_W]),
      .cn_inv_addr    (cn_inv_addr[0+:2*MUL_AW]),
      .cn_inv_data    (cn_inv_data[0+:2*MSG_W]),
      .cn_ch2msg_addr (cn_ch2msg_addr[0+:2*`KL_CH_W]),
      .cn_ch2msg_data (cn_ch2msg_data[0+:2*MSG_W]),
      .vn_a_addr      (vn_a_addr[0+:2*VNA_AW]),
      .vn_a_data      (vn_a_data[0+:2*MSG_W]),
      .vn_b_addr      (vn_b_addr[0+:4*MSG_W]),
      .vn_b_data      (vn_b_data[0+:2*MSG_W]),
      .vn_dec_addr    (vn_dec_addr[0+:4*MSG_W]),
      .vn_dec_data    (vn_dec_data[0+:2*GF_M_MAX])
  );

  // other lanes
  assign other_cn_mul_addr = cn_mul_addr[LANES*MUL_AW-1:2*MUL_AW];
  assign cn_mul_data[LANES*MSG_W-1:2*MSG_W] = other_cn_mul_data;
  assign other_cn_conv_addr = cn_conv_addr[LANES*6*MSG_W-1:12*MSG_W];
  assign cn_conv_data[LANES*3*MSG_W-1:6*MSG_W] = other_cn_conv_data;
  assign other_cn_inv_addr = cn_inv_addr[LANES*MUL_AW-1:2*MUL_AW];
  assign cn_inv_data[LANES*MSG_W-1:2*MSG_W] = other_cn_inv_data;
  assign other_cn_ch2msg_addr = cn_ch2msg_addr[LANES*`KL_CH_W-1:2*`KL_CH_W];
  assign cn_ch2msg_data[LANES*MSG_W-1:2*MSG_W] = other_cn_ch2msg_data;
  assign other_vn_a_addr = vn_a_addr[LANES*VNA_AW-1:2*VNA_AW];
  assign vn_a_data[LANES*MSG_W-1:2*MSG_W] = other_vn_a_data;
  assign other_vn_b_addr = vn_b_addr[LANES*2*MSG_W-1:4*MSG_W];
  assign vn_b_data[LANES*MSG_W-1:2*MSG_W] = other_vn_b_data;
  assign other_vn_dec_addr = vn_dec_addr[LANES*2*MSG_W-1:4*MSG_W];
  assign vn_dec_data[LANES*GF_M_MAX-1:2*GF_M_MAX] = other_vn_dec_data;

  // layered v2c and VN_DEC lookups between the two units
  wire [      LANES*MSG_W-1:0] vn_v2c;
  wire                         cn_vdec_en;
  wire [    LANES*2*MSG_W-1:0] cn_vdec_addr;

  kl_cnp #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_cnp (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .rst_n           (rst_n),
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
      .vn_out_valid    (vn_out_valid),
      .vn_out_edge     (vn_out_edge),
      .vn_out_group    (vn_out_group),
      .vn_out_msg      (vn_out_msg),
      .vn_dec_valid    (vn_dec_valid),
      .vn_dec_group    (vn_dec_group),
      .vn_dec          (vn_dec),
      .vn_v2c          (vn_v2c),
      .vn_a_addr       (vn_a_addr),
      .vn_a_data       (vn_a_data),
      .vn_b_addr       (vn_b_addr),
      .vn_b_data       (vn_b_data),
      .vn_dec_addr     (vn_dec_addr),
      .vn_dec_data     (vn_dec_data),
      .cn_vdec_en      (cn_vdec_en),
      .cn_vdec_addr    (cn_vdec_addr),
      .vn_active_count (vn_active_count),
      .busy            (vnp_busy)
  );

endmodule
