// Cover points of the decoder passes and the table banks
`include "kl_defs.vh"

module kl_iter_ctl_cov #(
    parameter integer GF_M_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_fe_job_valid,
    input logic                    s_fe_job_ready,
    input logic [  `KL_ITER_W-1:0] s_fe_job_max_iter,
    input logic [`KL_STATUS_W-1:0] s_fe_job_status,
    input logic [   `KL_SLOTS-1:0] prof_busy,

    // internal state
    input logic [             2:0] state_reg,
    input logic [             1:0] kind_reg,
    input logic [  `KL_ITER_W-1:0] iter_reg,
    input logic [  `KL_GF_M_W-1:0] job_m_reg,
    input logic                    last_iter,
    input logic                    selecting,
    input logic                    pass_start,
    input logic                    pass_set,
    input logic                    pick_bank,
    input logic [             1:0] sel_bank_reg,
    input logic [             1:0] job_selected_reg,
    input logic                    table_pass,
    input logic                    abort_hit,
    input logic [             1:0] need_ready,
    input logic                    load_valid_reg,
    input logic                    load_busy_reg,
    input logic                    load_next_reg,
    input logic                    start_fe,
    input logic                    start_vn,
    input logic                    cancel_now,
    input logic                    end_unneeded,
    input logic                    abort_release,
    input logic [  `KL_SLOT_W-1:0] load_slot_reg,
    input logic                    pass_done,
    input logic                    pass_syn,
    input logic                    converged
);

  // checks begin at the first reset edge
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire checked_rst_n = rst_n && reset_seen;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [1:0] STEP_CN = 2'd0;
  localparam logic [1:0] STEP_VN = 2'd1;
  localparam logic [1:0] STEP_CHECK = 2'd2;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_SETUP = 3'd3;
  localparam logic [2:0] ST_RUN = 3'd4;
  localparam logic [2:0] ST_ABORT = 3'd5;

  // how jobs end
  c_early_stop :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CN && pass_syn && converged);
  c_final_check_converged :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CHECK && converged);
  c_final_check_not_converged :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CHECK && !converged);
  c_limit_1 :
  cover property (s_fe_job_valid && s_fe_job_ready && s_fe_job_status == `KL_ST_OK &&
      s_fe_job_max_iter == 6'd1);
  c_limit_32 :
  cover property (s_fe_job_valid && s_fe_job_ready && s_fe_job_status == `KL_ST_OK &&
      s_fe_job_max_iter == 6'd32);
  c_error_pass_through :
  cover property (s_fe_job_valid && s_fe_job_ready && s_fe_job_status != `KL_ST_OK);
  c_abort_in_decoder :
  cover property (state_reg == ST_ABORT && abort_release);

  // A phase switch at the start of the last iteration, after which the idle
  // check-node bank takes the next job's first phase before this job leaves.
  // A bank change counts only after the job's first check-node selection,
  // because the first one moves to the bank loaded for the job and switches no
  // phase.
  reg switched_last_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n || state_reg == ST_IDLE) switched_last_reg <= 1'b0;
    else if (selecting && job_selected_reg[0] && kind_reg == STEP_CN && last_iter &&
             pick_bank != sel_bank_reg[0])
      switched_last_reg <= 1'b1;
  end
  c_switch_last_iter_prefetch :
  cover property (switched_last_reg && start_fe);

  // passes that wait for their set
  wire set_wait = state_reg == ST_SETUP && table_pass && !abort_hit && need_ready == 2'b00;
  c_cn_pass_waits :
  cover property (set_wait && kind_reg == STEP_CN && iter_reg != 6'd1);
  c_vn_pass_waits :
  cover property (set_wait && kind_reg == STEP_VN);
  c_vn_set_during_cn_pass :
  cover property (start_vn);

  // table loads that meet a profile load, a job end or an abort
  wire load_open = load_valid_reg || load_busy_reg;
  c_table_load_during_profile_load :
  cover property (load_open && prof_busy != '0);
  c_table_load_cancel_profile :
  cover property (cancel_now && prof_busy[load_slot_reg]);
  c_table_load_cancel_abort :
  cover property (cancel_now && abort_release && !load_next_reg);
  c_table_load_cancel_job_end :
  cover property (cancel_now && end_unneeded);
  c_abort_keeps_next_load :
  cover property (abort_release && load_busy_reg && load_next_reg && !cancel_now);

  // passes at the wide fields
  generate
    if (GF_M_MAX >= 5) begin : g_m5
      c_pass_m5 :
      cover property (pass_start && job_m_reg == 3'd5);
    end
    if (GF_M_MAX >= 6) begin : g_m6
      c_pass_m6 :
      cover property (pass_start && job_m_reg == 3'd6);
    end
  endgenerate

endmodule

bind kl_iter_ctl kl_iter_ctl_cov #(
    .GF_M_MAX(GF_M_MAX)
) u_kl_iter_ctl_cov (
    .*
);
