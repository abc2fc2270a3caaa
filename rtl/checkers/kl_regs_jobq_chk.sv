// Assertions bound into kl_regs_jobq
`include "kl_defs.vh"

module kl_regs_jobq_chk (
    input logic clk,
    input logic rst_n,

    input logic [`KL_AXIL_AW-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [`KL_AXIL_AW-1:0] s_axil_araddr,
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [`KL_AXIL_DW-1:0] s_axil_rdata,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic                   irq,

    input logic                  m_desc_rreq_valid,
    input logic                  m_desc_rreq_ready,
    input logic [`KL_ADDR_W-1:0] m_desc_rreq_addr,
    input logic [ `KL_LEN_W-1:0] m_desc_rreq_beats,
    input logic                  m_desc_rdata_valid,
    input logic                  m_desc_rdata_ready,
    input logic                  m_cpl_wreq_valid,
    input logic                  m_cpl_wreq_ready,
    input logic [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    input logic [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    input logic                  m_cpl_wdata_valid,
    input logic                  m_cpl_wdata_ready,
    input logic [`KL_AXI_DW-1:0] m_cpl_wdata,
    input logic                  m_cpl_wdone_valid,

    input logic                  job_load_valid,
    input logic                  job_load_ready,
    input logic                  job_enc_valid,
    input logic                  job_enc_ready,
    input logic                  job_dec_valid,
    input logic                  job_dec_ready,
    input logic [ `KL_TAG_W-1:0] job_tag,
    input logic [`KL_RING_W-1:0] job_ring,
    input logic [`KL_SLOT_W-1:0] job_slot,
    input logic [ `KL_LEN_W-1:0] job_e,
    input logic [ `KL_LEN_W-1:0] job_t,
    input logic [`KL_ADDR_W-1:0] job_src,
    input logic [`KL_ADDR_W-1:0] job_dst,

    input logic                 load_done_valid,
    input logic [`KL_TAG_W-1:0] load_done_tag,
    input logic                 enc_done_valid,
    input logic [`KL_TAG_W-1:0] enc_done_tag,
    input logic                 dec_done_valid,
    input logic [`KL_TAG_W-1:0] dec_done_tag,

    input logic [`KL_RINGS-1:0] abort_ring,
    input logic                 halt,

    // internal state
    input logic [             `KL_JOBS_MAX-1:0] busy,
    input logic [             `KL_JOBS_MAX-1:0] in_run,
    input logic [             `KL_JOBS_MAX-1:0] in_ready,
    input logic [`KL_JOBS_MAX*`KL_JOBS_MAX-1:0] e_older,
    input logic                                 disp_launch,
    input logic [             `KL_JOBS_MAX-1:0] launch_entry,
    input logic [                          2:0] cpl_state_reg,
    input logic [                `KL_RINGS-1:0] cpl_grant,
    input logic [                `KL_RINGS-1:0] ring_enable,
    input logic [                `KL_SLOTS-1:0] load_pending,
    input logic [                `KL_SLOTS-1:0] held_job,
    input logic [                          8:0] irq_status_reg,
    input logic [                          8:0] irq_enable_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int JOBS = `KL_JOBS_MAX;
  localparam logic [2:0] C_WAIT = 3'd3;

  // register port
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst_n || (!s_axil_awready && !s_axil_wready && !s_axil_arready));
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_aw_known :
  assert property (s_axil_awvalid |-> !$isunknown({s_axil_awaddr, s_axil_awprot}));
  a_ar_known :
  assert property (s_axil_arvalid |-> !$isunknown({s_axil_araddr, s_axil_arprot}));
  a_irq :
  assert property (irq == $past((irq_status_reg & irq_enable_reg) != 9'd0));

  // descriptor fetch and completion record clients
  a_desc_hold :
  assert property (m_desc_rreq_valid && !m_desc_rreq_ready |=> m_desc_rreq_valid && $stable(
      m_desc_rreq_addr
  ));
  a_desc_beats :
  assert property (@(posedge clk) !rst_n || !m_desc_rreq_valid || m_desc_rreq_beats == 16'd2);
  a_desc_halt :
  assert property ($rose(m_desc_rreq_valid) |-> !$past(halt));
  a_cpl_req_hold :
  assert property (m_cpl_wreq_valid && !m_cpl_wreq_ready |=> m_cpl_wreq_valid && $stable(
      m_cpl_wreq_addr
  ));
  a_cpl_data_hold :
  assert property (m_cpl_wdata_valid && !m_cpl_wdata_ready |=> m_cpl_wdata_valid && $stable(
      m_cpl_wdata
  ));
  a_cpl_beats :
  assert property (@(posedge clk) !rst_n || !m_cpl_wreq_valid || m_cpl_wreq_beats == 16'd1);
  a_cpl_wdone_expected :
  assert property (@(posedge clk) !rst_n || !m_cpl_wdone_valid || cpl_state_reg == C_WAIT);
  a_cpl_grant :
  assert property (@(posedge clk) !rst_n || $onehot0(cpl_grant));
  a_rdata_expected :
  assert property (@(posedge clk) !rst_n ||
      !((m_desc_rdata_valid || m_desc_rdata_ready) && m_desc_rreq_valid));

  // dispatch: one unit at a time, held until taken
  a_job_one :
  assert property (@(posedge clk) !rst_n || $onehot0(
      {job_load_valid, job_enc_valid, job_dec_valid}
  ));
  a_job_hold :
  assert property (
      (job_load_valid && !job_load_ready) || (job_enc_valid && !job_enc_ready) ||
      (job_dec_valid && !job_dec_ready) |=>
      $stable(
      {
        job_load_valid,
        job_enc_valid,
        job_dec_valid,
        job_tag,
        job_ring,
        job_slot,
        job_e,
        job_t,
        job_src,
        job_dst
      }
  ));
  a_job_halt :
  assert property ($rose(job_load_valid || job_enc_valid || job_dec_valid) |-> !$past(halt));
  a_launch_ready :
  assert property (@(posedge clk) !rst_n || !disp_launch || ((launch_entry & in_ready) != '0));

  // completions name a dispatched job
  a_load_done_tag :
  assert property (load_done_valid |-> in_run[load_done_tag]);
  a_enc_done_tag :
  assert property (enc_done_valid |-> in_run[enc_done_tag]);
  a_dec_done_tag :
  assert property (dec_done_valid |-> in_run[dec_done_tag]);

  // the age matrix is a strict order over busy entries
  generate
    for (genvar i = 0; i < JOBS; i++) begin : g_age
      for (genvar j = 0; j < JOBS; j++) begin : g_pair
        if (i != j) begin : g_other
          a_age_order :
          assert property (@(posedge clk) !rst_n || !(busy[i] && busy[j]) ||
              (e_older[i*JOBS+j] != e_older[j*JOBS+i]));
        end
      end
    end
  endgenerate

  // an aborting ring stays disabled, and a held job waits on a load
  a_abort_disabled :
  assert property (@(posedge clk) !rst_n || ((abort_ring & ring_enable) == '0));
  generate
    for (genvar s = 0; s < `KL_SLOTS; s++) begin : g_slot
      a_held_released :
      assert property (held_job[s] && !load_pending[s] |=> !held_job[s]);
    end
  endgenerate

  c_held :
  cover property (held_job != '0);
  c_abort :
  cover property (abort_ring != '0);

endmodule

bind kl_regs_jobq kl_regs_jobq_chk u_kl_regs_jobq_chk (.*);
