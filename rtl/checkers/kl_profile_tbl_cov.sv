// Cover points of profile loads
`include "kl_defs.vh"

module kl_profile_tbl_cov #(
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4,
    parameter integer CREDIT_W = 7
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_job_valid,
    input logic                    s_job_ready,
    input logic [  `KL_SLOT_W-1:0] s_job_slot,
    input logic [   `KL_RINGS-1:0] abort_ring,
    input logic                    m_prof_rdata_valid,
    input logic                    m_prof_rdata_ready,
    input logic                    m_prof_rdata_err,
    input logic [   `KL_SLOTS-1:0] prof_valid,
    input logic                    m_done_valid,
    input logic                    m_done_ready,
    input logic [`KL_STATUS_W-1:0] m_done_status,
    input logic                    s_tl_req_valid,
    input logic                    s_tl_req_ready,
    input logic                    s_tl_req_set,

    // internal state
    input logic [           1:0] state_reg,
    input logic [`KL_RING_W-1:0] ring_reg,
    input logic                  scalar_beat,
    input logic                  scalar_bad,
    input logic [           3:0] entry_bad,
    input logic                  refuse_reg,
    input logic                  abort_reg,
    input logic [         127:0] header_data_reg,
    input logic [           7:0] image_m_reg,
    input logic                  layout_beat,
    input logic                  layout_bad,
    input logic                  schedule_bad,
    input logic [`KL_SLOT_W-1:0] slot_reg,
    input logic [ `KL_SLOTS-1:0] prof_layered,
    input logic                  link_we,
    input logic [           2:0] link_flags,
    input logic                  m_prof_rreq_valid,
    input logic                  drop,
    input logic [ `KL_LEN_W-1:0] unasked_reg,
    input logic [  CREDIT_W-1:0] credit_reg,
    input logic [  CREDIT_W-1:0] ask_words,
    input logic                  tl_active
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_DATA = 2'd1;

  // refusals found in the header and in the row-order entries
  c_refused_header :
  cover property (scalar_beat && scalar_bad);
  c_refused_entry_range :
  cover property (entry_bad != '0 && !refuse_reg);
  c_refused_version_1 :
  cover property (scalar_beat && header_data_reg[15:8] == 8'd1);
  c_refused_m_above_limit :
  cover property (scalar_beat && int'(header_data_reg[23:16]) > GF_M_MAX
      && header_data_reg[23:16] < 8'd8);
  c_refused_message_width :
  cover property (layout_beat && layout_bad && int'(header_data_reg[7:0]) != MSG_W);
  c_refused_field_limit :
  cover property (layout_beat && layout_bad && int'(header_data_reg[15:8]) != GF_M_MAX);
  c_refused_label_gf32 :
  cover property (entry_bad != '0 && image_m_reg == 8'd5);
  c_refused_label_gf64 :
  cover property (entry_bad != '0 && image_m_reg == 8'd6);

  // GF(32) and GF(64) profiles loaded
  c_loaded_gf32 :
  cover property (m_done_valid && m_done_ready && m_done_status ==
  `KL_ST_OK
  && image_m_reg == 8'd5);
  c_loaded_gf64 :
  cover property (m_done_valid && m_done_ready && m_done_status ==
  `KL_ST_OK
  && image_m_reg == 8'd6);

  // schedules: a layered profile loaded, an unknown schedule refused alone
  c_loaded_layered :
  cover property (m_done_valid && m_done_ready && m_done_status ==
  `KL_ST_OK
  && prof_layered[slot_reg]);
  c_refused_schedule :
  cover property (layout_beat && schedule_bad && !layout_bad);

  // column links of each kind: degree 3 with a and b each before or after
  // the entry in the row-order list, degree 2 with a before or after it
  c_link_degree_3_none_before :
  cover property (link_we && link_flags == 3'b100);
  c_link_degree_3_a_before :
  cover property (link_we && link_flags == 3'b101);
  c_link_degree_3_b_before :
  cover property (link_we && link_flags == 3'b110);
  c_link_degree_3_both_before :
  cover property (link_we && link_flags == 3'b111);
  c_link_degree_2_after :
  cover property (link_we && link_flags == 3'b000);
  c_link_degree_2_before :
  cover property (link_we && link_flags == 3'b001);

  // broadcasts of each set
  c_broadcast_check_node_set :
  cover property (s_tl_req_valid && s_tl_req_ready && !s_tl_req_set);
  c_broadcast_variable_node_set :
  cover property (s_tl_req_valid && s_tl_req_ready && s_tl_req_set);

  // a table request held back for buffer room while a phase set broadcast
  // has the store port
  c_load_waits_for_room :
  cover property (state_reg == ST_DATA && !drop && !m_prof_rreq_valid && unasked_reg != '0 &&
                  credit_reg < ask_words && tl_active);

  c_read_error :
  cover property (m_prof_rdata_valid && m_prof_rdata_ready && m_prof_rdata_err);

  // an abort while a valid slot is being overwritten
  reg reload_reg;
  always_ff @(posedge clk) begin
    if (s_job_valid && s_job_ready) reload_reg <= prof_valid[s_job_slot];
  end
  c_abort_during_reload :
  cover property (state_reg != ST_IDLE && abort_ring[ring_reg] && !abort_reg && reload_reg);
  c_abort_during_load :
  cover property (state_reg != ST_IDLE && abort_ring[ring_reg] && !abort_reg);

endmodule

bind kl_profile_tbl kl_profile_tbl_cov #(
    .MSG_W   (MSG_W),
    .GF_M_MAX(GF_M_MAX),
    .CREDIT_W(CREDIT_W)
) u_kl_profile_tbl_cov (
    .link_flags(link_data[2*`KL_CIRC_W+:3]),
    .*
);
