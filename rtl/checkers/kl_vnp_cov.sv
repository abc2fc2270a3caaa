// Cover points of the columns that reach the variable-node lanes
`include "kl_defs.vh"

module kl_vnp_cov (
    input logic clk,
    input logic rst_n,

    input logic                  vn_in_valid,
    input logic                  vn_in_node_start,
    input logic [`KL_VDEG_W-1:0] vn_in_degree,
    input logic                  vn_in_layered,
    input logic                  vn_in_read_a,
    input logic                  vn_in_read_b,
    input logic                  cn_vdec_en
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire column_start = vn_in_valid && !vn_in_layered && vn_in_node_start;
  wire layer_edge = vn_in_valid && vn_in_layered;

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

  // layered edges reading a, b or both, back to back, and a VN_DEC lookup of
  // the check-node lanes beside one
  c_layered_a :
  cover property (layer_edge && vn_in_read_a && !vn_in_read_b);
  c_layered_b :
  cover property (layer_edge && !vn_in_read_a && vn_in_read_b);
  c_layered_both :
  cover property (layer_edge && vn_in_read_a && vn_in_read_b);
  c_layered_back_to_back :
  cover property (layer_edge ##1 layer_edge);
  c_layered_vdec :
  cover property (layer_edge && cn_vdec_en);

endmodule

bind kl_vnp kl_vnp_cov u_kl_vnp_cov (.*);
