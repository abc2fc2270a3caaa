// Cover points of the list rules of a profile image
`include "kl_defs.vh"

module kl_profile_tbl_check_cov (
    input logic clk,
    input logic rst_n,

    // internal state
    input logic [           2:0] check_state_reg,
    input logic [`KL_GF_M_W-1:0] image_m,
    input logic                  lower_product_equal,
    input logic                  row_bad,
    input logic                  order_bad,
    input logic                  col_bad,
    input logic                  degree_bad
);

  // checks begin at the first reset edge
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire checked_rst_n = rst_n && reset_seen;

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

  // label ratio 1 in the wide fields
  c_refused_ratio_gf32 :
  cover property (check_state_reg == CK_FINAL && lower_product_equal && image_m == 3'd5);
  c_refused_ratio_gf64 :
  cover property (check_state_reg == CK_FINAL && lower_product_equal && image_m == 3'd6);

endmodule

bind kl_profile_tbl_check kl_profile_tbl_check_cov u_kl_profile_tbl_check_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .check_state_reg    (check_state_reg),
    .image_m            (image_m),
    .lower_product_equal(lower_product_reg == diag_product_reg),
    .row_bad            (row_bad),
    .order_bad          (order_bad),
    .col_bad            (col_bad),
    .degree_bad         (degree_bad)
);
