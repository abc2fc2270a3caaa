`include "kl_defs.vh"

// Serial check-node lanes in lockstep, one shared control and LANES datapaths.
// A row group arrives in reverse edge order through CH2MSG, CN_MUL and the
// backward chain, and leaves in forward order through the forward chain, the
// combine and CN_INV, starting as its edge 0 reaches CN_MUL.
// Two groups overlap in a lane, one arriving and one leaving, and the GF syndrome
// of the decisions is accumulated on the arriving side.
// A layered group takes v2c from kl_vnp in place of the message and leaves a cycle
// later, each c2v with the new decision that VN_DEC gives for v2c and c2v.
module kl_cnp #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,
    input wire [`KL_GF_M_W-1:0] gf_m,

    // edges in, reverse edge order within a row group
    input wire                       cn_in_valid,
    input wire                       cn_in_first_pass,
    input wire                       cn_in_table_en,
    input wire                       cn_in_syn_en,
    input wire                       cn_in_node_start,
    input wire                       cn_in_node_end,
    input wire [      `KL_DEG_W-1:0] cn_in_edge,
    input wire [      `KL_DEG_W-1:0] cn_in_degree,
    input wire                       cn_in_group,
    input wire [    GF_M_MAX-1:0] cn_in_label,
    input wire [ LANES*`KL_CH_W-1:0] cn_in_msg,
    input wire [LANES*GF_M_MAX-1:0] cn_in_dec,
    input wire                       cn_in_layered,
    input wire [    LANES*MSG_W-1:0] cn_in_v2c,

    // check-to-variable messages out, forward edge order
    output wire                      cn_out_valid,
    output wire [     `KL_DEG_W-1:0] cn_out_edge,
    output wire                      cn_out_group,
    output wire [   LANES*MSG_W-1:0] cn_out_msg,
    output wire                      cn_out_layered,
    output wire [LANES*GF_M_MAX-1:0] cn_out_dec,
    output wire                      cn_out_changed,

    // syndrome of each row group, at its end
    output wire             cn_syn_valid,
    output wire [LANES-1:0] cn_syn_nonzero,

    // table lookups
    output wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr,
    input  wire [              LANES*MSG_W-1:0] cn_mul_data,
    output wire [            LANES*6*MSG_W-1:0] cn_conv_addr,
    input  wire [            LANES*3*MSG_W-1:0] cn_conv_data,
    output wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr,
    input  wire [              LANES*MSG_W-1:0] cn_inv_data,
    output wire [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    input  wire [              LANES*MSG_W-1:0] cn_ch2msg_data,
    output wire                                 cn_vdec_en,
    output wire [            LANES*2*MSG_W-1:0] cn_vdec_addr,
    input  wire [           LANES*GF_M_MAX-1:0] vn_dec_data,

    // activity
    output wire [LANE_CNT_W-1:0] cn_active_count,
    output wire [LANE_CNT_W-1:0] syn_active_count,
    output wire                  busy
);

  `include "kl_params.vh"
  `include "kl_gf.vh"

  localparam integer LABEL_MSG_W = GF_M_MAX + MSG_W;
  localparam integer STORE_DEPTH = 2 * `KL_DEG_MAX;
  localparam [LANE_CNT_W-1:0] ALL_LANES = LANES[LANE_CNT_W-1:0];

  // Input stage
  wire in_table = cn_in_valid && cn_in_table_en;
  wire in_syn = cn_in_valid && cn_in_syn_en;
  wire in_any = in_table || in_syn;
  wire in_layer = cn_in_valid && cn_in_layered;

  reg in_valid_reg;
  reg in_syn_valid_reg;
  reg in_first_pass_reg;
  reg in_start_reg;
  reg in_end_reg;
  reg [`KL_DEG_W-1:0] in_edge_reg;
  reg [`KL_DEG_W-1:0] in_degree_reg;
  reg in_group_reg;
  reg [GF_M_MAX-1:0] in_label_reg;
  reg [GF_M_MAX*GF_M_MAX-1:0] in_syn_matrix_reg;
  reg [GF_M_MAX-1:0] field_mask_reg;
  reg in_layered_reg;
  reg [`KL_DEG_MAX-1:0] in_edge_onehot_reg;
  reg group_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_syn_valid_reg <= 1'b0;
      group_open_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_table;
      in_syn_valid_reg <= in_syn;
      if (cn_in_valid && cn_in_node_end) group_open_reg <= 1'b0;
      else if (cn_in_valid && cn_in_node_start) group_open_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_any) begin
      in_first_pass_reg <= cn_in_first_pass;
      in_start_reg <= cn_in_node_start;
      in_end_reg <= cn_in_node_end;
      in_edge_reg <= cn_in_edge;
      in_degree_reg <= cn_in_degree;
      in_group_reg <= cn_in_group;
      in_label_reg <= cn_in_label;
      in_layered_reg <= cn_in_layered;
    end
  end

  // store entry of a layered edge, decoded here so that its gate enables come
  // straight from flops
  always @(posedge clk) begin
    if (in_layer) in_edge_onehot_reg <= {{(`KL_DEG_MAX - 1) {1'b0}}, 1'b1} << cn_in_edge;
  end

  // The label goes to the syndrome lanes as its multiplication matrix in the
  // field of the job, so that no lane decodes the field degree.
  always @(posedge clk) begin
    if (in_syn) in_syn_matrix_reg <= kl_gf_mul_matrix(gf_m, cn_in_label);
  end

  // the decision bits of the field, for the layered change flag
  always @(posedge clk) begin
    if (in_layer) field_mask_reg <= ~({GF_M_MAX{1'b1}} << gf_m);
  end

  // Message stage (CH2MSG)
  reg y_valid_reg;
  reg y_start_reg;
  reg y_end_reg;
  reg [`KL_DEG_W-1:0] y_edge_reg;
  reg y_group_reg;
  reg [GF_M_MAX-1:0] y_row_reg;

  always @(posedge clk) begin
    if (!rst_n) y_valid_reg <= 1'b0;
    else y_valid_reg <= in_valid_reg;
  end

  // CN_MUL and CN_INV take label - 1 as their row. The label is known a
  // stage before the message, so the decrement is registered here and kept
  // off the lookup path, and the label store holds the row from then on.
  always @(posedge clk) begin
    if (in_valid_reg) begin
      y_start_reg <= in_start_reg;
      y_end_reg <= in_end_reg;
      y_edge_reg <= in_edge_reg;
      y_group_reg <= in_group_reg;
      y_row_reg <= in_label_reg - 1'b1;
    end
  end

  // Product stage (CN_MUL), then the backward chain and the stores
  reg t_valid_reg;
  reg t_start_reg;
  reg t_end_reg;
  reg t_group_reg;
  reg [GF_M_MAX-1:0] t_row_reg;
  reg [`KL_DEG_MAX-1:1] t_edge_onehot_reg;

  // The store entry of the edge is decoded one stage early, so that the store
  // gates take their enables straight from flops. Edge 0 has no entry.
  wire [`KL_DEG_MAX-1:1] y_edge_onehot =
      {{(`KL_DEG_MAX - 2) {1'b0}}, 1'b1} << (y_edge_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) t_valid_reg <= 1'b0;
    else t_valid_reg <= y_valid_reg;
  end

  always @(posedge clk) begin
    if (y_valid_reg) begin
      t_edge_onehot_reg <= y_edge_onehot;
      t_start_reg <= y_start_reg;
      t_end_reg <= y_end_reg;
      t_group_reg <= y_group_reg;
      t_row_reg <= y_row_reg;
    end
  end

  // The chain stops at edge 0. b_1 stays in the chain register until the
  // departure takes it.
  wire chain_en = t_valid_reg && !t_end_reg;

  // Store gates, one per entry and shared by all lanes, under one gate for
  // the stores. Entry k of the t store and of the label rows is written by edge k,
  // and b_k goes to entry k - 1 of the b store because b_0 is never used. The
  // departure takes edge 0's row, t_0, t_1 and b_1 before they reach the stores,
  // and the last step takes the forward chain alone, so it reads neither t_(d-1)
  // nor b_d. Only the entries that are read are built: rows of edges 1 to 11, t of
  // edges 2 to 10 and b_2 to b_11.
  localparam integer T_PORTS = `KL_DEG_MAX - 3;
  localparam integer B_PORTS = `KL_DEG_MAX - 2;

  wire [2*T_PORTS-1:0] t_store_clk;
  wire [2*B_PORTS-1:0] b_store_clk;
  wire [GF_M_MAX-1:0] row_view[0:31];
  wire [1:0] store_slot_en = chain_en ? (t_group_reg ? 2'b10 : 2'b01) : 2'b00;
  wire store_clk;

  kl_clock_gate u_store_gate (
      .clk    (clk),
      .en     (chain_en),
      .test_en(test_en),
      .gclk   (store_clk)
  );

  genvar entry;
  generate
    for (entry = 0; entry < 32; entry = entry + 1) begin : g_store
      if (entry < STORE_DEPTH && entry % `KL_DEG_MAX != 0) begin : g_used
        localparam integer SLOT = entry / `KL_DEG_MAX;
        localparam integer EDGE = entry % `KL_DEG_MAX;
        reg [GF_M_MAX-1:0] row_reg;
        wire t_entry_clk;

        kl_clock_gate u_t_entry_gate (
            .clk    (store_clk),
            .en     (store_slot_en[SLOT] && t_edge_onehot_reg[EDGE]),
            .test_en(test_en),
            .gclk   (t_entry_clk)
        );

        always @(posedge t_entry_clk) begin
          row_reg <= t_row_reg;
        end

        if (EDGE >= 2 && EDGE < `KL_DEG_MAX - 1) begin : g_t_port
          assign t_store_clk[SLOT*T_PORTS+EDGE-2] = t_entry_clk;
        end

        if (EDGE < `KL_DEG_MAX - 1) begin : g_b_port
          kl_clock_gate u_b_entry_gate (
              .clk    (store_clk),
              .en     (store_slot_en[SLOT] && t_edge_onehot_reg[EDGE+1]),
              .test_en(test_en),
              .gclk   (b_store_clk[SLOT*B_PORTS+EDGE-1])
          );
        end

        assign row_view[entry] = row_reg;
      end else begin : g_pad
        assign row_view[entry] = {GF_M_MAX{1'b0}};
      end
    end
  endgenerate

  // Layered store gates, one per entry of both slots and shared by all lanes.
  // An edge writes its entry in the input stage. The entry is read at the
  // edge's combine stage, at the latest in the cycle before the group two
  // behind it, which shares the slot, writes there.
  wire used_store_en = in_valid_reg && in_layered_reg;
  wire [1:0] used_slot_en = used_store_en ? (in_group_reg ? 2'b10 : 2'b01) : 2'b00;
  wire used_clk;
  wire [STORE_DEPTH-1:0] used_store_clk;

  kl_clock_gate u_used_gate (
      .clk    (clk),
      .en     (used_store_en),
      .test_en(test_en),
      .gclk   (used_clk)
  );

  generate
    for (entry = 0; entry < STORE_DEPTH; entry = entry + 1) begin : g_used_gate
      localparam integer SLOT = entry / `KL_DEG_MAX;
      localparam integer EDGE = entry % `KL_DEG_MAX;

      kl_clock_gate u_used_entry_gate (
          .clk    (used_clk),
          .en     (used_slot_en[SLOT] && in_edge_onehot_reg[EDGE]),
          .test_en(test_en),
          .gclk   (used_store_clk[entry])
      );
    end
  endgenerate

  // Departure scheduling. A group leaves one edge a cycle, and step 0 runs in
  // the cycle its edge 0 is in CN_MUL. Step 0 needs only t_0, t_1 and b_1,
  // which the lanes take from the arrival stages, and every later step finds
  // its store entries written. The degree-drop bubbles on the input make sure
  // the group before it has taken its last step by then.
  reg depart_active_reg;
  reg depart_first_reg;
  reg depart_slot_reg;
  reg depart_layered_reg;
  reg [`KL_DEG_W-1:0] depart_edge_reg;
  reg [`KL_DEG_W-1:0] depart_read_edge_reg;
  reg [`KL_DEG_W-1:0] depart_degree_reg;

  wire depart_start = in_valid_reg && in_end_reg;
  wire depart_last = (depart_edge_reg == depart_degree_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      depart_active_reg <= 1'b0;
      depart_first_reg  <= 1'b0;
      depart_slot_reg   <= 1'b0;
      depart_edge_reg   <= {`KL_DEG_W{1'b0}};
    end else begin
      depart_first_reg <= depart_start;
      if (depart_start) begin
        depart_active_reg <= 1'b1;
        depart_slot_reg   <= in_group_reg;
        depart_edge_reg   <= {`KL_DEG_W{1'b0}};
      end else if (depart_active_reg) begin
        depart_active_reg <= !depart_last;
        depart_edge_reg   <= depart_edge_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (depart_start) begin
      depart_read_edge_reg <= {{(`KL_DEG_W - 1) {1'b0}}, 1'b1};
      depart_degree_reg <= in_degree_reg;
      depart_layered_reg <= in_layered_reg;
    end else if (depart_active_reg) begin
      depart_read_edge_reg <= depart_read_edge_reg + 1'b1;
    end
  end

  // Each step reads the stores for the next one. Step d - 1 takes the forward
  // chain alone, so steps d - 2 and d - 1 read nothing.
  wire read_en = depart_active_reg && !depart_last
      && depart_read_edge_reg != depart_degree_reg - 1'b1;

  // Chain and combine stage
  reg combine_valid_reg;
  reg [`KL_DEG_W-1:0] combine_edge_reg;
  reg combine_group_reg;
  reg combine_layered_reg;
  reg [GF_M_MAX-1:0] combine_row_reg;
  wire [4:0] row_read_index = (depart_slot_reg ? `KL_DEG_MAX : 0) + {1'b0, depart_edge_reg};

  always @(posedge clk) begin
    if (!rst_n) combine_valid_reg <= 1'b0;
    else combine_valid_reg <= depart_active_reg;
  end

  // edge 0's row is still in the CN_MUL stage
  always @(posedge clk) begin
    if (depart_active_reg) begin
      combine_edge_reg  <= depart_edge_reg;
      combine_group_reg <= depart_slot_reg;
      combine_layered_reg <= depart_layered_reg;
      combine_row_reg <= depart_first_reg ? y_row_reg : row_view[row_read_index];
    end
  end

  // Output stage (CN_INV)
  reg out_valid_reg;
  reg [`KL_DEG_W-1:0] out_edge_reg;
  reg out_group_reg;
  reg out_layered_reg;

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= combine_valid_reg;
  end

  always @(posedge clk) begin
    if (combine_valid_reg) begin
      out_edge_reg  <= combine_edge_reg;
      out_group_reg <= combine_group_reg;
      out_layered_reg <= combine_layered_reg;
    end
  end

  // Decision stage of a layered edge (VN_DEC), whose output leaves from here
  wire used_read_en = combine_valid_reg && combine_layered_reg;
  wire late_en = out_valid_reg && out_layered_reg;
  reg late_valid_reg;
  reg [`KL_DEG_W-1:0] late_edge_reg;
  reg late_group_reg;

  always @(posedge clk) begin
    if (!rst_n) late_valid_reg <= 1'b0;
    else late_valid_reg <= late_en;
  end

  always @(posedge clk) begin
    if (late_en) begin
      late_edge_reg  <= out_edge_reg;
      late_group_reg <= out_group_reg;
    end
  end

  // Syndrome report
  wire syn_report = in_syn_valid_reg && in_end_reg;
  reg  syn_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) syn_valid_reg <= 1'b0;
    else syn_valid_reg <= syn_report;
  end

  // Lanes
  wire [LANES-1:0] lane_changed;
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kl_cnp_lane #(
          .MSG_W   (MSG_W),
          .GF_M_MAX(GF_M_MAX)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_msg      (cn_in_msg[lane*`KL_CH_W+:`KL_CH_W]),
          .in_dec      (cn_in_dec[lane*GF_M_MAX+:GF_M_MAX]),
          .in_msg_en   (in_table),
          .in_dec_en   (in_syn),
          .in_v2c      (cn_in_v2c[lane*MSG_W+:MSG_W]),
          .in_take_v2c (in_layer && !cn_in_first_pass),
          .first_pass  (in_first_pass_reg),
          .y_en        (in_valid_reg),
          .mul_row     (y_row_reg),
          .t_en        (y_valid_reg && !y_end_reg),
          .chain_en    (chain_en),
          .chain_start (t_start_reg),
          .t_store_clk (t_store_clk),
          .b_store_clk (b_store_clk),
          .read_en     (read_en),
          .read_slot   (depart_slot_reg),
          .read_edge   (depart_read_edge_reg),
          .forward_en  (depart_active_reg && !depart_last),
          .combine_en  (depart_active_reg),
          .depart_first(depart_first_reg),
          .depart_last (depart_last),
          .first_bypass(t_valid_reg),
          .out_en      (combine_valid_reg),
          .inv_row     (combine_row_reg),
          .used_store_clk(used_store_clk),
          .used_read_en  (used_read_en),
          .used_read_slot(combine_group_reg),
          .used_read_edge(combine_edge_reg),
          .late_en       (late_en),
          .late_out      (late_valid_reg),
          .field_mask    (field_mask_reg),
          .syn_matrix  (in_syn_matrix_reg),
          .syn_en      (in_syn_valid_reg),
          .syn_start   (in_start_reg),
          .syn_report  (syn_report),
          .syn_nonzero (cn_syn_nonzero[lane]),
          .out_msg     (cn_out_msg[lane*MSG_W+:MSG_W]),
          .out_dec     (cn_out_dec[lane*GF_M_MAX+:GF_M_MAX]),
          .dec_changed (lane_changed[lane]),
          .mul_addr    (cn_mul_addr[lane*LABEL_MSG_W+:LABEL_MSG_W]),
          .mul_data    (cn_mul_data[lane*MSG_W+:MSG_W]),
          .conv_addr   (cn_conv_addr[lane*6*MSG_W+:6*MSG_W]),
          .conv_data   (cn_conv_data[lane*3*MSG_W+:3*MSG_W]),
          .inv_addr    (cn_inv_addr[lane*LABEL_MSG_W+:LABEL_MSG_W]),
          .inv_data    (cn_inv_data[lane*MSG_W+:MSG_W]),
          .ch2msg_addr (cn_ch2msg_addr[lane*`KL_CH_W+:`KL_CH_W]),
          .ch2msg_data (cn_ch2msg_data[lane*MSG_W+:MSG_W]),
          .vdec_addr   (cn_vdec_addr[lane*2*MSG_W+:2*MSG_W]),
          .vdec_data   (vn_dec_data[lane*GF_M_MAX+:GF_M_MAX])
      );
    end
  endgenerate

  // Activity. The lanes share one control, so every lane has the same enable.
  wire datapath_enable = in_table || in_valid_reg || y_valid_reg || t_valid_reg
      || depart_active_reg || combine_valid_reg || late_en;
  wire syn_enable = in_syn || in_syn_valid_reg;

  wire table_held = in_valid_reg || y_valid_reg || t_valid_reg || depart_active_reg
      || combine_valid_reg || out_valid_reg || late_valid_reg;

  assign cn_active_count  = datapath_enable ? ALL_LANES : {LANE_CNT_W{1'b0}};
  assign syn_active_count = syn_enable ? ALL_LANES : {LANE_CNT_W{1'b0}};
  wire syn_held = in_syn_valid_reg || group_open_reg;

  assign busy = in_table || table_held || syn_enable || group_open_reg || syn_valid_reg;

  // A flooding output leaves from the CN_INV stage and a layered one from the
  // decision stage. The lanes drain between jobs, so the two never meet.
  assign cn_out_valid = (out_valid_reg && !out_layered_reg) || late_valid_reg;
  assign cn_out_edge = late_valid_reg ? late_edge_reg : out_edge_reg;
  assign cn_out_group = late_valid_reg ? late_group_reg : out_group_reg;
  assign cn_out_layered = late_valid_reg;
  assign cn_out_changed = late_valid_reg && (|lane_changed);
  assign cn_vdec_en = late_en;
  assign cn_syn_valid = syn_valid_reg;

endmodule
