// Cover points of profile loads
`include "kl_defs.vh"

module kl_profile_tbl_cov (
    input logic clk,
    input logic rst_n,

    input logic                  s_job_valid,
    input logic                  s_job_ready,
    input logic [`KL_SLOT_W-1:0] s_job_slot,
    input logic [ `KL_RINGS-1:0] abort_ring,
    input logic                  m_prof_rdata_valid,
    input logic                  m_prof_rdata_ready,
    input logic                  m_prof_rdata_err,
    input logic [ `KL_SLOTS-1:0] prof_valid,

    // internal state
    input logic [           2:0] state_reg,
    input logic [`KL_RING_W-1:0] ring_reg,
    input logic                  scalar_beat,
    input logic                  scalar_bad,
    input logic [           3:0] entry_bad,
    input logic                  refuse_reg,
    input logic                  abort_reg
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [2:0] ST_IDLE = 3'd0;

  // refusals found in the header and in the row-order entries
  c_refused_header :
  cover property (scalar_beat && scalar_bad);
  c_refused_entry_range :
  cover property (entry_bad != '0 && !refuse_reg);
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

bind kl_profile_tbl kl_profile_tbl_cov u_kl_profile_tbl_cov (.*);
