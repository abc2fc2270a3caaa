// Cover points of the columns that reach the variable-node lanes
`include "kl_defs.vh"

module kl_vnp_cov (
    input logic clk,
    input logic rst_n,

    input logic                  vn_in_valid,
    input logic                  vn_in_node_start,
    input logic [`KL_VDEG_W-1:0] vn_in_degree
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire column_start = vn_in_valid && vn_in_node_start;

  covergroup cg_columns @(posedge clk);
    cp_degree: coverpoint vn_in_degree iff (checked_rst_n && column_start) {
      bins d2 = {2};
      bins d3 = {3};
    }
  endgroup
  cg_columns cg_columns_inst = new();

  // a degree drop from one column to the next
  reg [`KL_VDEG_W-1:0] last_degree_reg;
  always_ff @(posedge clk) begin
    if (column_start) last_degree_reg <= vn_in_degree;
  end
  c_col_drop_3_2 :
  cover property (column_start && vn_in_degree == 2'd2 && last_degree_reg == 2'd3);

endmodule

bind kl_vnp kl_vnp_cov u_kl_vnp_cov (.*);
