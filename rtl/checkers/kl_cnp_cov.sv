// Cover points of the rows that reach the check-node lanes
`include "kl_defs.vh"

module kl_cnp_cov #(
    parameter int GF_M_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [ `KL_GF_M_W-1:0] gf_m,
    input logic                   cn_in_valid,
    input logic                   cn_in_table_en,
    input logic                   cn_in_node_start,
    input logic                   cn_in_node_end,
    input logic [  `KL_DEG_W-1:0] cn_in_degree,
    input logic [GF_M_MAX-1:0] cn_in_label,
    input logic                   cn_in_syn_en,
    input logic                   cn_syn_valid,
    input logic                   cn_in_layered,
    input logic                   cn_in_first_pass,
    input logic                   cn_out_valid,
    input logic                   cn_out_layered,
    input logic                   cn_out_changed
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire row_start = cn_in_valid && cn_in_table_en && cn_in_node_start;
  wire row_edge = cn_in_valid && cn_in_table_en;

  // alpha^(q-2), the inverse of alpha, in the polynomial basis of each field
  logic [GF_M_MAX-1:0] inverse_alpha;
  always_comb begin
    case (gf_m)
      3'd2: inverse_alpha = GF_M_MAX'(3);
      3'd3: inverse_alpha = GF_M_MAX'(5);
      3'd5: inverse_alpha = GF_M_MAX'(18);
      3'd6: inverse_alpha = GF_M_MAX'(33);
      default: inverse_alpha = GF_M_MAX'(9);
    endcase
  end

  // row degrees, fields and labels
  covergroup cg_rows @(posedge clk);
    cp_degree: coverpoint cn_in_degree iff (checked_rst_n && row_start) {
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
    cp_field: coverpoint gf_m iff (checked_rst_n && row_start) {
      bins m2 = {2};
      bins m3 = {3};
      bins m4 = {4};
      bins m5 = {5};
      bins m6 = {6};
    }
    cp_label: coverpoint cn_in_label iff (checked_rst_n && row_edge) {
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
  cg_rows cg_rows_inst = new();

  // a row of degree 12 whose labels are all alpha^(q-2)
  reg row_inverse_reg;
  reg [`KL_DEG_W-1:0] row_degree_reg;
  wire row_inverse_now = (cn_in_node_start || row_inverse_reg) && cn_in_label == inverse_alpha;
  wire [`KL_DEG_W-1:0] row_degree_now = cn_in_node_start ? cn_in_degree : row_degree_reg;
  always_ff @(posedge clk) begin
    if (row_edge) begin
      row_inverse_reg <= row_inverse_now;
      row_degree_reg  <= row_degree_now;
    end
  end
  c_row12_inverse_labels :
  cover property (row_edge && cn_in_node_end && row_inverse_now && row_degree_now == 4'd12);

  // syndromes reported in GF(32) and GF(64), and the top label of each
  localparam logic [GF_M_MAX-1:0] LABEL_TOP_32 = GF_M_MAX'(31);
  localparam logic [GF_M_MAX-1:0] LABEL_TOP_64 = GF_M_MAX'(63);
  wire syn_row_end = cn_in_valid && cn_in_syn_en && cn_in_node_end;
  reg [2:0] syn_field_reg;
  reg [1:0] syn_field_delay_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n) syn_field_delay_reg <= 2'b00;
    else syn_field_delay_reg <= {syn_field_delay_reg[0], syn_row_end};
    if (syn_row_end) syn_field_reg <= gf_m;
  end
  c_syndrome_gf32 :
  cover property (cn_syn_valid && syn_field_delay_reg[1] && syn_field_reg == 3'd5);
  c_syndrome_gf64 :
  cover property (cn_syn_valid && syn_field_delay_reg[1] && syn_field_reg == 3'd6);
  c_label_31_gf32 :
  cover property (row_edge && gf_m == 3'd5 && cn_in_label == LABEL_TOP_32);
  c_label_63_gf64 :
  cover property (row_edge && gf_m == 3'd6 && cn_in_label == LABEL_TOP_64);

  // a degree drop from one row to the next
  reg [`KL_DEG_W-1:0] last_degree_reg;
  always_ff @(posedge clk) begin
    if (row_start) last_degree_reg <= cn_in_degree;
  end
  c_row_drop_12_4 :
  cover property (row_start && cn_in_degree == 4'd4 && last_degree_reg == 4'd12);

  // a layered row whose edges take CH2MSG and v2c, and layered outputs that
  // leave every decision as it was
  reg layer_first_reg;
  reg layer_v2c_reg;
  wire layer_edge = row_edge && cn_in_layered;
  wire layer_first_now = (!cn_in_node_start && layer_first_reg) || cn_in_first_pass;
  wire layer_v2c_now = (!cn_in_node_start && layer_v2c_reg) || !cn_in_first_pass;
  always_ff @(posedge clk) begin
    if (layer_edge) begin
      layer_first_reg <= layer_first_now;
      layer_v2c_reg   <= layer_v2c_now;
    end
  end
  c_layered_first_pass_mix :
  cover property (layer_edge && cn_in_node_end && layer_first_now && layer_v2c_now);
  c_layered_unchanged :
  cover property (cn_out_valid && cn_out_layered && !cn_out_changed);
  c_layered_changed :
  cover property (cn_out_valid && cn_out_layered && cn_out_changed);

endmodule

bind kl_cnp kl_cnp_cov #(.GF_M_MAX(GF_M_MAX)) u_kl_cnp_cov (.*);
