// Assertions for kl_msgmem_perm
`include "kl_defs.vh"

module kl_msgmem_perm_chk #(
    parameter integer LANES   = 16,
    parameter integer EDGES   = 6144,
    parameter integer EDGE_AW = $clog2(EDGES / LANES),
    parameter integer NODE_W  = 3,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // step stream
    input wire                   s_step_valid,
    input wire                   s_step_ready,
    input wire [            1:0] s_step_kind,
    input wire                   s_step_first_pass,
    input wire                   s_step_syn,
    input wire                   s_step_half,
    input wire [    EDGE_AW-1:0] s_step_base,
    input wire [  `KL_COL_W-1:0] s_step_col,
    input wire [`KL_SHIFT_W-1:0] s_step_shift,
    input wire [GF_M_MAX-1:0] s_step_label,
    input wire [    `KL_Z_W-1:0] s_step_z,
    input wire [    `KL_Z_W-1:0] s_step_z0,
    input wire                   s_step_node_start,
    input wire                   s_step_node_end,
    input wire [  `KL_DEG_W-1:0] s_step_edge,
    input wire [  `KL_DEG_W-1:0] s_step_degree,
    input wire                   mm_idle,

    // lanes
    input wire                  cn_in_valid,
    input wire [ `KL_DEG_W-1:0] cn_in_edge,
    input wire [ `KL_DEG_W-1:0] cn_in_degree,
    input wire                  cn_out_valid,
    input wire [ `KL_DEG_W-1:0] cn_out_edge,
    input wire                  cn_out_group,
    input wire                  vn_in_valid,
    input wire [`KL_VDEG_W-1:0] vn_in_edge,
    input wire [`KL_VDEG_W-1:0] vn_in_degree,
    input wire                  vn_out_valid,
    input wire [`KL_VDEG_W-1:0] vn_out_edge,
    input wire                  vn_out_group,
    input wire                  vn_dec_valid,
    input wire                  vn_dec_group,
    input wire                  dec_rd_en,

    // internal
    input wire                     step_take,
    input wire                     step_group,
    input wire [         NODE_W:0] node_count,
    input wire [         NODE_W:0] dec_count,
    input wire                     p2_edge_claim,
    input wire                     p2_dec_read,
    input wire [LANES*EDGE_AW-1:0] edge_rd_addr,
    input wire                     edge_wr_en,
    input wire [LANES*EDGE_AW-1:0] edge_wr_addr
);

  `include "kl_chk_start.svh"

  localparam integer EDGE_DEPTH = EDGES / LANES;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [NODE_W:0] SLOTS = 1 << NODE_W;

  // step handshake
  a_step_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (s_step_valid && !s_step_ready) |=> s_step_valid && $stable(
      {
    s_step_kind,
    s_step_first_pass,
    s_step_syn,
    s_step_half,
    s_step_base,
    s_step_col,
    s_step_shift,
    s_step_label,
    s_step_z,
    s_step_z0,
    s_step_node_start,
    s_step_node_end,
    s_step_edge,
    s_step_degree
  }
  ))
  else $error("kl_msgmem_perm: step changed while stalled");

  a_step_edge_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_step_valid |-> s_step_edge < s_step_degree)
  else $error("kl_msgmem_perm: step edge %0d not below degree %0d", s_step_edge, s_step_degree);

  a_step_shift_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_step_valid |-> {1'b0, s_step_shift} < s_step_z && s_step_z0 < s_step_z)
  else $error("kl_msgmem_perm: shift or z0 outside Z");

  // lane buses
  a_one_lane_kind :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(cn_in_valid && vn_in_valid))
  else $error("kl_msgmem_perm: both lane kinds fed in one cycle");

  a_cn_in_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_edge < cn_in_degree)
  else $error("kl_msgmem_perm: check-node edge outside degree");

  a_vn_in_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_in_valid |-> vn_in_edge < vn_in_degree)
  else $error("kl_msgmem_perm: variable-node edge outside degree");

  // one write source per bank and cycle
  a_one_edge_writer :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(cn_out_valid && vn_out_valid))
  else $error("kl_msgmem_perm: two edge memory writes in one cycle");

  // write-back only against a record
  a_out_has_record :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (cn_out_valid || vn_out_valid) |-> node_count != '0)
  else $error("kl_msgmem_perm: lane output without a node record");

  a_dec_has_record :
  assert property (@(posedge clk) disable iff (!checked_rst_n) vn_dec_valid |-> dec_count != '0)
  else $error("kl_msgmem_perm: decision output without a record");

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      node_count <= SLOTS && dec_count <= SLOTS)
  else $error("kl_msgmem_perm: node record ring overflow");

  // decision port ownership
  a_dec_port_free :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(dec_rd_en && p2_dec_read))
  else $error("kl_msgmem_perm: decision read of kl_output during a syndrome read");

  // group bits of the lane outputs follow the nodes in issue order
  bit node_groups [$];
  int node_degrees[$];
  bit dec_groups  [$];

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      node_groups.delete();
      node_degrees.delete();
      dec_groups.delete();
    end else begin
      if (cn_out_valid || vn_out_valid) begin
        if (node_groups.size() == 0) begin
          $error("kl_msgmem_perm: lane output with no node outstanding");
        end else begin
          if ((cn_out_valid ? cn_out_group : vn_out_group) != node_groups[0])
            $error("kl_msgmem_perm: output group does not match its node");
          if ((cn_out_valid ? int'(cn_out_edge) : int'(vn_out_edge)) == node_degrees[0] - 1) begin
            void'(node_groups.pop_front());
            void'(node_degrees.pop_front());
          end
        end
      end
      if (vn_dec_valid) begin
        if (dec_groups.size() == 0) $error("kl_msgmem_perm: decision with no node outstanding");
        else if (vn_dec_group != dec_groups.pop_front())
          $error("kl_msgmem_perm: decision group does not match its node");
      end
      if (step_take && s_step_node_start && s_step_kind != STEP_CHECK) begin
        node_groups.push_back(step_group);
        node_degrees.push_back(int'(s_step_degree));
        if (s_step_kind == STEP_VN) dec_groups.push_back(step_group);
      end
    end
  end

  // Every edge location a step claims (read from the edge memory, or filled
  // from the channel in the first pass) is written back exactly once before it
  // is claimed again, and nothing is left pending when the unit reports idle.
  bit pending[LANES][EDGE_DEPTH];
  int reads;
  int writes;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      foreach (pending[b, w]) pending[b][w] <= 1'b0;
      reads  <= 0;
      writes <= 0;
    end else begin
      for (int b = 0; b < LANES; b++) begin
        if (edge_wr_en) begin
          if (!pending[b][edge_wr_addr[b*EDGE_AW+:EDGE_AW]])
            $error(
                "kl_msgmem_perm: bank %0d word %0d written unread",
                b,
                edge_wr_addr[b*EDGE_AW+:EDGE_AW]
            );
          pending[b][edge_wr_addr[b*EDGE_AW+:EDGE_AW]] <= 1'b0;
        end
        if (p2_edge_claim) begin
          if (pending[b][edge_rd_addr[b*EDGE_AW+:EDGE_AW]])
            $error(
                "kl_msgmem_perm: bank %0d word %0d read twice before its write",
                b,
                edge_rd_addr[b*EDGE_AW+:EDGE_AW]
            );
          pending[b][edge_rd_addr[b*EDGE_AW+:EDGE_AW]] <= 1'b1;
        end
      end
      reads  <= reads + (p2_edge_claim ? LANES : 0);
      writes <= writes + (edge_wr_en ? LANES : 0);
      if (mm_idle && reads != writes)
        $error("kl_msgmem_perm: idle after %0d edge reads but %0d writes", reads, writes);
    end
  end

endmodule

bind kl_msgmem_perm kl_msgmem_perm_chk #(
    .LANES  (LANES),
    .EDGES  (EDGES),
    .EDGE_AW(EDGE_AW),
    .NODE_W (NODE_W),
    .GF_M_MAX(GF_M_MAX)
) u_kl_msgmem_perm_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_step_valid     (s_step_valid),
    .s_step_ready     (s_step_ready),
    .s_step_kind      (s_step_kind),
    .s_step_first_pass(s_step_first_pass),
    .s_step_syn       (s_step_syn),
    .s_step_half      (s_step_half),
    .s_step_base      (s_step_base),
    .s_step_col       (s_step_col),
    .s_step_shift     (s_step_shift),
    .s_step_label     (s_step_label),
    .s_step_z         (s_step_z),
    .s_step_z0        (s_step_z0),
    .s_step_node_start(s_step_node_start),
    .s_step_node_end  (s_step_node_end),
    .s_step_edge      (s_step_edge),
    .s_step_degree    (s_step_degree),
    .mm_idle          (mm_idle),
    .cn_in_valid      (cn_in_valid),
    .cn_in_edge       (cn_in_edge),
    .cn_in_degree     (cn_in_degree),
    .cn_out_valid     (cn_out_valid),
    .cn_out_edge      (cn_out_edge),
    .cn_out_group     (cn_out_group),
    .vn_in_valid      (vn_in_valid),
    .vn_in_edge       (vn_in_edge),
    .vn_in_degree     (vn_in_degree),
    .vn_out_valid     (vn_out_valid),
    .vn_out_edge      (vn_out_edge),
    .vn_out_group     (vn_out_group),
    .vn_dec_valid     (vn_dec_valid),
    .vn_dec_group     (vn_dec_group),
    .dec_rd_en        (dec_rd_en),
    .step_take        (step_take),
    .step_group       (step_group),
    .node_count       (node_count),
    .dec_count        (dec_count),
    .p2_edge_claim    (p2_valid_reg && !p2_is_check),
    .p2_dec_read      (p2_dec_read),
    .edge_rd_addr     (edge_rd_addr),
    .edge_wr_en       (edge_wr_en),
    .edge_wr_addr     (edge_wr_addr)
);
