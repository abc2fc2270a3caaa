`include "kl_defs.vh"

// Variable-node lanes of degree 2 and 3 in lockstep, one shared control and LANES
// datapaths. Edges of a column group arrive in column order with the channel
// index, and the node's outputs leave in edge order, one a cycle, starting in the
// cycle its last edge passes VN_A, while the next node arrives. The decision of
// each node follows one cycle after its output 0. A layered edge holds no node and
// leaves as v2c two cycles after it arrives.
module kl_vnp #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // edges in, column order within a column group
    input wire                      vn_in_valid,
    input wire                      vn_in_node_start,
    input wire                      vn_in_node_end,
    input wire [    `KL_VDEG_W-1:0] vn_in_edge,
    input wire [    `KL_VDEG_W-1:0] vn_in_degree,
    input wire                      vn_in_group,
    input wire [   LANES*MSG_W-1:0] vn_in_msg,
    input wire [LANES*`KL_CH_W-1:0] vn_in_ch,

    // layered edges
    input wire                   vn_in_layered,
    input wire                   vn_in_read_a,
    input wire                   vn_in_read_b,
    input wire [LANES*MSG_W-1:0] vn_in_msg_b,

    // variable-to-check messages and decisions out
    output wire                       vn_out_valid,
    output wire [     `KL_VDEG_W-1:0] vn_out_edge,
    output wire                       vn_out_group,
    output wire [    LANES*MSG_W-1:0] vn_out_msg,
    output wire                       vn_dec_valid,
    output wire                       vn_dec_group,
    output wire [LANES*GF_M_MAX-1:0] vn_dec,

    // layered variable-to-check messages
    output wire [LANES*MSG_W-1:0] vn_v2c,

    // table lookups
    output wire [LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    input  wire [           LANES*MSG_W-1:0] vn_a_data,
    output wire [         LANES*2*MSG_W-1:0] vn_b_addr,
    input  wire [           LANES*MSG_W-1:0] vn_b_data,
    output wire [         LANES*2*MSG_W-1:0] vn_dec_addr,
    input  wire [       LANES*GF_M_MAX-1:0] vn_dec_data,

    // VN_DEC lookups of the check-node lanes in a layered job
    input wire                     cn_vdec_en,
    input wire [LANES*2*MSG_W-1:0] cn_vdec_addr,

    // activity
    output wire [LANE_CNT_W-1:0] vn_active_count,
    output wire                  busy
);

  `include "kl_params.vh"

  localparam integer CH_MSG_W = `KL_CH_W + MSG_W;
  localparam [LANE_CNT_W-1:0] ALL_LANES = LANES[LANE_CNT_W-1:0];
  localparam [`KL_VDEG_W-1:0] DEGREE_3 = 2'd3;

  wire flood_valid = vn_in_valid && !vn_in_layered;
  wire layer_valid = vn_in_valid && vn_in_layered;

  // Input stage
  reg in_valid_reg;
  reg in_end_reg;
  reg [`KL_VDEG_W-1:0] in_edge_reg;
  reg in_degree3_reg;
  reg in_group_reg;
  reg group_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      group_open_reg <= 1'b0;
    end else begin
      in_valid_reg <= flood_valid;
      if (flood_valid && vn_in_node_end) group_open_reg <= 1'b0;
      else if (flood_valid && vn_in_node_start) group_open_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (flood_valid) begin
      in_end_reg <= vn_in_node_end;
      in_edge_reg <= vn_in_edge;
      in_degree3_reg <= (vn_in_degree == DEGREE_3);
      in_group_reg <= vn_in_group;
    end
  end

  // Departure steps. Step 0 is the cycle in which the last edge is in the input
  // stage, steps 1 and 2 follow from the counter.
  wire step_zero = in_valid_reg && in_end_reg;
  reg  depart_active_reg;
  reg  depart_step2_reg;
  reg  depart_degree3_reg;
  reg  depart_group_reg;

  wire depart_more = depart_active_reg && depart_degree3_reg && !depart_step2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      depart_active_reg <= 1'b0;
      depart_step2_reg  <= 1'b0;
    end else if (step_zero) begin
      depart_active_reg <= 1'b1;
      depart_step2_reg  <= 1'b0;
    end else begin
      depart_active_reg <= depart_more;
      depart_step2_reg  <= depart_more;
    end
  end

  always @(posedge clk) begin
    if (step_zero) begin
      depart_degree3_reg <= in_degree3_reg;
      depart_group_reg   <= in_group_reg;
    end
  end

  // Layered stages, VN_A then VN_B or a register. The flooding nodes have
  // drained before a layered edge arrives, so the two never share a stage.
  reg layer_b_valid_reg;
  reg layer_both_reg;
  reg v2c_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_b_valid_reg <= 1'b0;
      v2c_valid_reg <= 1'b0;
    end else begin
      layer_b_valid_reg <= layer_valid;
      v2c_valid_reg <= layer_b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (layer_valid) layer_both_reg <= vn_in_read_a && vn_in_read_b;
  end

  wire out_en = step_zero || depart_active_reg;
  wire read_group = step_zero ? in_group_reg : depart_group_reg;
  wire out_from_b = layer_b_valid_reg ? layer_both_reg :
      step_zero ? in_degree3_reg : depart_degree3_reg;
  wire [`KL_VDEG_W-1:0] step_edge = step_zero ? 2'd0 : depart_step2_reg ? 2'd2 : 2'd1;

  // Selects of the next cycle, from which the lanes register their VN_B and
  // VN_DEC addresses a cycle ahead, only before a departure step. They differ
  // from the registered selects only after a reset, when no output is enabled.
  wire next_first = flood_valid && vn_in_node_end;
  wire next_out_en = next_first || step_zero || depart_more;
  wire next_second = step_zero || !depart_more;
  wire next_group = next_first ? vn_in_group : read_group;

  // Output stage
  reg out_valid_reg;
  reg [`KL_VDEG_W-1:0] out_edge_reg;
  reg out_group_reg;

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= out_en;
  end

  always @(posedge clk) begin
    if (out_en) begin
      out_edge_reg  <= step_edge;
      out_group_reg <= read_group;
    end
  end

  // Decision stage
  wire dec_en = out_valid_reg && (out_edge_reg == 2'd0);
  reg  dec_valid_reg;
  reg  dec_group_reg;

  always @(posedge clk) begin
    if (!rst_n) dec_valid_reg <= 1'b0;
    else dec_valid_reg <= dec_en;
  end

  always @(posedge clk) begin
    if (dec_en) dec_group_reg <= out_group_reg;
  end

  // The check-node lanes take the VN_DEC ports only in a layered job, when this
  // unit looks up no decision.
  wire [LANES*2*MSG_W-1:0] own_dec_addr;

  assign vn_dec_addr = cn_vdec_en ? cn_vdec_addr : own_dec_addr;

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kl_vnp_lane #(
          .MSG_W   (MSG_W),
          .GF_M_MAX(GF_M_MAX)
      ) u_lane (
          .clk           (clk),
          .in_msg        (vn_in_msg[lane*MSG_W+:MSG_W]),
          .in_ch         (vn_in_ch[lane*`KL_CH_W+:`KL_CH_W]),
          .in_en         (flood_valid),
          .in_msg_b      (vn_in_msg_b[lane*MSG_W+:MSG_W]),
          .layer_en      (layer_valid),
          .layer_read_a  (vn_in_read_a),
          .layer_b_en    (layer_b_valid_reg),
          .store_en      (in_valid_reg),
          .store_group   (in_group_reg),
          .store_edge    (in_edge_reg),
          .read_group    (read_group),
          .step_first    (step_zero),
          .out_from_b    (out_from_b),
          .out_en        (out_en),
          .next_out_en   (next_out_en),
          .next_first    (next_first),
          .next_second   (next_second),
          .next_group    (next_group),
          .dec_en        (dec_en),
          .out_msg       (vn_out_msg[lane*MSG_W+:MSG_W]),
          .dec           (vn_dec[lane*GF_M_MAX+:GF_M_MAX]),
          .a_addr        (vn_a_addr[lane*CH_MSG_W+:CH_MSG_W]),
          .a_data        (vn_a_data[lane*MSG_W+:MSG_W]),
          .b_addr        (vn_b_addr[lane*2*MSG_W+:2*MSG_W]),
          .b_data        (vn_b_data[lane*MSG_W+:MSG_W]),
          .dec_addr      (own_dec_addr[lane*2*MSG_W+:2*MSG_W]),
          .dec_data      (vn_dec_data[lane*GF_M_MAX+:GF_M_MAX])
      );
    end
  endgenerate

  // Activity. The lanes share one control, so every lane has the same enable.
  wire datapath_enable = vn_in_valid || in_valid_reg || depart_active_reg || dec_en
      || layer_b_valid_reg;

  assign vn_active_count = datapath_enable ? ALL_LANES : {LANE_CNT_W{1'b0}};
  wire held = in_valid_reg || depart_active_reg || group_open_reg || out_valid_reg || dec_valid_reg
      || layer_b_valid_reg || v2c_valid_reg;

  assign busy = vn_in_valid || held;

  assign vn_out_valid = out_valid_reg;
  assign vn_out_edge = out_edge_reg;
  assign vn_out_group = out_group_reg;
  assign vn_dec_valid = dec_valid_reg;
  assign vn_dec_group = dec_group_reg;
  assign vn_v2c = vn_out_msg;

endmodule
