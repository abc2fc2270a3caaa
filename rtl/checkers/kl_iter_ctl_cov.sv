// Cover points of the decoder passes and the table banks
`include "kl_defs.vh"

module kl_iter_ctl_cov (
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
    input logic                    last_iter,
    input logic                    selecting,
    input logic                    pick_bank,
    input logic                    sel_bank_reg,
    input logic                    job_selected_reg,
    input logic                    load_valid_reg,
    input logic                    load_busy_reg,
    input logic                    load_current_reg,
    input logic                    start_prefetch,
    input logic                    cancel_now,
    input logic                    abort_release,
    input logic [  `KL_SLOT_W-1:0] load_slot_reg,
    input logic                    pass_done,
    input logic                    pass_syn,
    input logic                    converged
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [1:0] STEP_CN = 2'd0;
  localparam logic [1:0] STEP_CHECK = 2'd2;
  localparam logic [2:0] ST_IDLE = 3'd0;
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
  // bank takes the next job's first phase before this job leaves. A bank
  // change counts only after the job's first selection, because the first
  // one moves to the bank that was loaded for the job and switches no phase.
  reg switched_last_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n || state_reg == ST_IDLE) switched_last_reg <= 1'b0;
    else if (selecting && job_selected_reg && kind_reg == STEP_CN && last_iter &&
             pick_bank != sel_bank_reg)
      switched_last_reg <= 1'b1;
  end
  c_switch_last_iter_prefetch :
  cover property (switched_last_reg && start_prefetch);

  // table loads that meet a profile load or an abort
  wire load_open = load_valid_reg || load_busy_reg;
  c_table_load_during_profile_load :
  cover property (load_open && prof_busy != '0);
  c_table_load_cancel_profile :
  cover property (cancel_now && prof_busy[load_slot_reg]);
  c_table_load_cancel_abort :
  cover property (cancel_now && abort_release && load_current_reg);

endmodule

bind kl_iter_ctl kl_iter_ctl_cov u_kl_iter_ctl_cov (.*);
