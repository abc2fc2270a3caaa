// Cover points of the decoder passes, the step stream and the table banks
`include "kl_defs.vh"

module kl_iter_ctl_cov (
    input logic clk,
    input logic rst_n,

    input logic                    fe_job_valid,
    input logic                    fe_job_ready,
    input logic [  `KL_ITER_W-1:0] fe_job_max_iter,
    input logic [`KL_STATUS_W-1:0] fe_job_status,
    input logic [   `KL_SLOTS-1:0] prof_busy,

    input logic                   step_valid,
    input logic                   step_ready,
    input logic [            1:0] step_kind,
    input logic [`KL_SHIFT_W-1:0] step_shift,
    input logic [`KL_LABEL_W-1:0] step_label,
    input logic [    `KL_Z_W-1:0] step_z,
    input logic                   step_node_start,
    input logic                   step_node_end,
    input logic [  `KL_DEG_W-1:0] step_degree,
    input logic [ `KL_GF_M_W-1:0] gf_m,

    // internal state
    input logic [             2:0] state_reg,
    input logic [             1:0] kind_reg,
    input logic                    last_iter,
    input logic                    selecting,
    input logic                    pick_bank,
    input logic                    sel_bank_reg,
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [1:0] STEP_CN = 2'd0;
  localparam logic [1:0] STEP_VN = 2'd1;
  localparam logic [1:0] STEP_CHECK = 2'd2;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_RUN = 3'd4;
  localparam logic [2:0] ST_ABORT = 3'd5;

  wire step_take = step_valid && step_ready;
  wire cn_start = step_take && step_kind == STEP_CN && step_node_start;
  wire vn_start = step_take && step_kind == STEP_VN && step_node_start;

  // alpha^(q-2), the inverse of alpha, in the polynomial basis of each field
  logic [`KL_LABEL_W-1:0] inverse_alpha;
  always_comb begin
    case (gf_m)
      3'd2: inverse_alpha = 4'd3;
      3'd3: inverse_alpha = 4'd5;
      default: inverse_alpha = 4'd9;
    endcase
  end

  // node degrees and labels as they are issued
  covergroup cg_steps @(posedge clk);
    cp_row_degree: coverpoint step_degree iff (rst_n && cn_start) {
      bins d4 = {4};
      bins d5 = {5};
      bins d6 = {6};
      bins d7 = {7};
      bins d8 = {8};
      bins d9 = {9};
      bins d10 = {10};
      bins d11 = {11};
      bins d12 = {12};
    }
    cp_col_degree: coverpoint step_degree iff (rst_n && vn_start) {
      bins d2 = {2};
      bins d3 = {3};
    }
    cp_field: coverpoint gf_m iff (rst_n && cn_start) {
      bins m2 = {2};
      bins m3 = {3};
      bins m4 = {4};
    }
    cp_label: coverpoint step_label iff (rst_n && step_take && step_kind == STEP_CN) {
      bins h1 = {1};
      bins h2 = {2};
      bins h3 = {3};
      bins h4 = {4};
      bins h5 = {5};
      bins h6 = {6};
      bins h7 = {7};
      bins h8 = {8};
      bins h9 = {9};
      bins h10 = {10};
      bins h11 = {11};
      bins h12 = {12};
      bins h13 = {13};
      bins h14 = {14};
      bins h15 = {15};
    }
  endgroup
  cg_steps cg_steps_inst = new();

  c_z16_shift15 :
  cover property (step_take && step_z == 8'd16 && step_shift == 7'd15);
  c_z128 :
  cover property (step_take && step_z == 8'd128);

  // a row of degree 12 whose labels are all alpha^(q-2)
  reg row_inverse_reg;
  wire row_inverse_now = (step_node_start || row_inverse_reg) && step_label == inverse_alpha;
  always_ff @(posedge clk) begin
    if (step_take && step_kind == STEP_CN) row_inverse_reg <= row_inverse_now;
  end
  reg [`KL_DEG_W-1:0] row_degree_reg;
  always_ff @(posedge clk) begin
    if (cn_start) row_degree_reg <= step_degree;
  end
  c_row12_inverse_labels :
  cover property (step_take && step_kind == STEP_CN && step_node_end && row_inverse_now &&
      (step_node_start ? step_degree : row_degree_reg) == 4'd12);

  // degree drops from one node to the next within a pass
  reg [`KL_DEG_W-1:0] last_cn_degree_reg;
  reg [`KL_DEG_W-1:0] last_vn_degree_reg;
  always_ff @(posedge clk) begin
    if (cn_start) last_cn_degree_reg <= step_degree;
    if (vn_start) last_vn_degree_reg <= step_degree;
    if (step_take && step_kind == STEP_CHECK) last_cn_degree_reg <= '0;
  end
  c_row_drop_12_4 :
  cover property (cn_start && step_degree == 4'd4 && last_cn_degree_reg == 4'd12);
  c_col_drop_3_2 :
  cover property (vn_start && step_degree == 4'd2 && last_vn_degree_reg == 4'd3);

  // how jobs end
  c_early_stop :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CN && pass_syn && converged);
  c_final_check_converged :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CHECK && converged);
  c_final_check_not_converged :
  cover property (state_reg == ST_RUN && pass_done && kind_reg == STEP_CHECK && !converged);
  c_limit_1 :
  cover property (fe_job_valid && fe_job_ready && fe_job_status == `KL_ST_OK &&
      fe_job_max_iter == 6'd1);
  c_limit_32 :
  cover property (fe_job_valid && fe_job_ready && fe_job_status == `KL_ST_OK &&
      fe_job_max_iter == 6'd32);
  c_error_pass_through :
  cover property (fe_job_valid && fe_job_ready && fe_job_status != `KL_ST_OK);
  c_abort_in_decoder :
  cover property (state_reg == ST_ABORT && abort_release);

  // A phase switch at the start of the last iteration, after which the idle
  // bank takes the next job's first phase before this job leaves.
  reg switched_last_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || state_reg == ST_IDLE) switched_last_reg <= 1'b0;
    else if (selecting && kind_reg == STEP_CN && last_iter && pick_bank != sel_bank_reg)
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
