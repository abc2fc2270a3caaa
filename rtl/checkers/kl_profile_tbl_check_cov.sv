// Cover points of the list rules of a profile image
`include "kl_defs.vh"

module kl_profile_tbl_check_cov (
    input logic clk,
    input logic rst_n,

    // internal state
    input logic [2:0] check_state_reg,
    input logic       row_bad,
    input logic       order_bad,
    input logic       col_bad,
    input logic       degree_bad
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [2:0] CK_FINAL = 3'd4;

  // one refusal per list rule group
  c_refused_row_list :
  cover property (row_bad);
  c_refused_column_order :
  cover property (order_bad);
  c_refused_column_list :
  cover property (col_bad);
  c_refused_degree :
  cover property (check_state_reg == CK_FINAL && degree_bad);

endmodule

bind kl_profile_tbl_check kl_profile_tbl_check_cov u_kl_profile_tbl_check_cov (.*);
