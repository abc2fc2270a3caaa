// Assertions for kl_vnp
module kl_vnp_chk #(
    parameter integer LANES = 16,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  vn_in_valid,
    input logic                  vn_in_node_start,
    input logic                  vn_in_node_end,
    input logic [           1:0] vn_in_edge,
    input logic [           1:0] vn_in_degree,
    input logic                  vn_in_group,
    input logic                  vn_in_layered,
    input logic                  vn_out_valid,
    input logic [           1:0] vn_out_edge,
    input logic                  vn_out_group,
    input logic                  vn_dec_valid,
    input logic                  vn_dec_group,
    input logic                  vn_v2c_valid,
    input logic                  cn_vdec_en,
    input logic [LANE_CNT_W-1:0] vn_active_count,
    input logic                  busy,
    // internal
    input logic                  step_zero,
    input logic                  depart_active,
    input logic                  held,
    input logic                  dec_lookup,
    input logic                  layer_b_valid,
    input logic                  flood_held,
    input logic [LANES*2*MSG_W-1:0] own_dec_addr
);

  `include "kl_chk_start.svh"

  localparam [LANE_CNT_W-1:0] ALL_LANES = LANE_CNT_W'(LANES);

  // Node start, end, edge and degree mean nothing on a layered edge.
  wire flood_valid = vn_in_valid && !vn_in_layered;
  wire layer_valid = vn_in_valid && vn_in_layered;

  // input bookkeeping
  logic open_reg;
  logic [1:0] edge_reg;
  logic [1:0] degree_reg;
  logic group_reg;
  logic seen_group_reg;
  logic seen_end_reg;
  logic [1:0] end_degree_reg;
  logic [2:0] since_end_reg;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      open_reg <= 1'b0;
      seen_group_reg <= 1'b0;
      seen_end_reg <= 1'b0;
      since_end_reg <= '0;
    end else begin
      if (since_end_reg != 3'd7) since_end_reg <= since_end_reg + 3'd1;
      if (flood_valid) begin
        open_reg   <= !vn_in_node_end;
        edge_reg   <= vn_in_edge;
        degree_reg <= vn_in_degree;
        group_reg  <= vn_in_group;
        if (vn_in_node_start) seen_group_reg <= 1'b1;
        if (vn_in_node_end) begin
          seen_end_reg   <= 1'b1;
          end_degree_reg <= vn_in_degree;
          since_end_reg  <= 3'd1;
        end
      end
    end
  end

  // column group protocol on the inputs
  a_degree_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid |-> vn_in_degree == 2'd2 || vn_in_degree == 2'd3)
  else $error("kl_vnp: degree %0d", vn_in_degree);

  a_start_flag :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid |-> vn_in_node_start == (vn_in_edge == 2'd0))
  else $error("kl_vnp: node_start does not mark edge 0");

  a_end_flag :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid |-> vn_in_node_end == (vn_in_edge == vn_in_degree - 2'd1))
  else $error("kl_vnp: node_end does not mark edge d - 1");

  a_column_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid && open_reg |-> !vn_in_node_start && vn_in_edge == edge_reg + 2'd1
      && vn_in_degree == degree_reg && vn_in_group == group_reg)
  else
    $error("kl_vnp: edge %0d does not follow edge %0d of its column group", vn_in_edge, edge_reg);

  a_group_toggles :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid && vn_in_node_start && seen_group_reg |-> vn_in_group != group_reg)
  else $error("kl_vnp: group bit did not toggle");

  // a bubble where the degree drops from 3 to 2
  a_degree_drop_bubble :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      flood_valid && vn_in_node_end && seen_end_reg |-> since_end_reg >= {1'b0, end_degree_reg})
  else
    $error(
        "kl_vnp: column group ends %0d cycles after one of degree %0d",
        since_end_reg,
        end_degree_reg
    );

  // At most two nodes in a lane: a node starts to leave only after the one before
  // it has left.
  a_two_nodes :
  assert property (@(posedge clk) disable iff (!checked_rst_n) step_zero |-> !depart_active)
  else $error("kl_vnp: node starts to leave while the one before is still leaving");

  // The two schedules share the VN_A and VN_B ports and the output register,
  // so a layered edge finds no flooding node in the lane and the other way round.
  a_layered_alone :
  assert property (@(posedge clk) disable iff (!checked_rst_n) layer_valid |-> !flood_held)
  else $error("kl_vnp: layered edge while a flooding node is in the lane");

  a_flooding_alone :
  assert property (@(posedge clk) disable iff (!checked_rst_n) flood_valid |-> !layer_b_valid)
  else $error("kl_vnp: flooding edge while a layered edge is in the lane");

  // v2c two cycles after its edge, when the check-node bus takes the step
  a_v2c_two_cycles :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && layer_valid |-> ##2 vn_v2c_valid)
  else $error("kl_vnp: no v2c two cycles after a layered edge");

  a_v2c_from_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_v2c_valid |-> $past(layer_valid, 2))
  else $error("kl_vnp: v2c without a layered edge two cycles before");

  a_v2c_no_flooding_output :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_v2c_valid |-> !vn_out_valid && !vn_dec_valid)
  else $error("kl_vnp: flooding output beside a layered v2c");

  // The VN_DEC ports serve one unit at a time.
  a_vdec_one_user :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cn_vdec_en |-> !dec_lookup)
  else $error("kl_vnp: VN_DEC looked up by both lane units in one cycle");

  // The own VN_DEC addresses hold while layered edges pass, so that only the
  // check-node lanes' lookups move the VN_DEC read trees.
  wire layer_in_lanes = layer_valid || layer_b_valid || vn_v2c_valid;

  a_own_vdec_held :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layer_in_lanes |=> $stable(own_dec_addr))
  else $error("kl_vnp: own VN_DEC address changed while a layered edge was in the lanes");

  // outputs in edge order, one decision per node after its output 0
  logic out_seen_reg;
  logic [1:0] out_edge_reg;
  logic out_group_reg;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      out_seen_reg <= 1'b0;
    end else if (vn_out_valid) begin
      out_seen_reg  <= 1'b1;
      out_edge_reg  <= vn_out_edge;
      out_group_reg <= vn_out_group;
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_out_valid && out_seen_reg && vn_out_edge != 2'd0
      |-> vn_out_edge == out_edge_reg + 2'd1 && vn_out_group == out_group_reg)
  else $error("kl_vnp: output edge %0d follows edge %0d", vn_out_edge, out_edge_reg);

  a_out_edge_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n) vn_out_valid |-> vn_out_edge != 2'd3)
  else $error("kl_vnp: output edge 3");

  a_dec_follows :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && vn_out_valid && vn_out_edge == 2'd0 |=>
      vn_dec_valid && vn_dec_group == $past(vn_out_group))
  else $error("kl_vnp: no decision after output 0");

  a_dec_only_after_out0 :
  assert property (@(posedge clk) disable iff (!checked_rst_n) vn_dec_valid |-> $past(
      vn_out_valid && vn_out_edge == 2'd0
  ))
  else $error("kl_vnp: decision without output 0");

  // activity
  a_active_count :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_active_count == '0 || vn_active_count == ALL_LANES)
  else $error("kl_vnp: vn_active_count %0d", vn_active_count);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !busy |-> vn_active_count == '0 && !vn_out_valid && !vn_dec_valid && !vn_v2c_valid)
  else $error("kl_vnp: activity while not busy");

  a_reset_state :
  assert property (@(posedge clk)
      reset_seen && !rst_n |=> !vn_out_valid && !vn_dec_valid && !vn_v2c_valid && !held)
  else $error("kl_vnp: output or held node after reset");

endmodule

bind kl_vnp kl_vnp_chk #(
    .LANES     (LANES),
    .MSG_W     (MSG_W),
    .LANE_CNT_W(LANE_CNT_W)
) u_kl_vnp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .vn_in_valid     (vn_in_valid),
    .vn_in_node_start(vn_in_node_start),
    .vn_in_node_end  (vn_in_node_end),
    .vn_in_edge      (vn_in_edge),
    .vn_in_degree    (vn_in_degree),
    .vn_in_group     (vn_in_group),
    .vn_in_layered   (vn_in_layered),
    .vn_out_valid    (vn_out_valid),
    .vn_out_edge     (vn_out_edge),
    .vn_out_group    (vn_out_group),
    .vn_dec_valid    (vn_dec_valid),
    .vn_dec_group    (vn_dec_group),
    .vn_v2c_valid    (v2c_valid_reg),
    .cn_vdec_en      (cn_vdec_en),
    .vn_active_count (vn_active_count),
    .busy            (busy),
    .step_zero       (step_zero),
    .depart_active   (depart_active_reg),
    .held            (held),
    .dec_lookup      (dec_en),
    .layer_b_valid   (layer_b_valid_reg),
    .flood_held      (in_valid_reg || depart_active_reg || group_open_reg || out_valid_reg
                      || dec_valid_reg),
    .own_dec_addr    (own_dec_addr)
);
