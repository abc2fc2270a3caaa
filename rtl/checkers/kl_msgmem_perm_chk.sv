// Assertions for kl_msgmem_perm
`include "kl_defs.vh"

module kl_msgmem_perm_chk #(
    parameter integer LANES   = 16,
    parameter integer EDGES   = 6144,
    parameter integer EDGE_AW = $clog2(EDGES / LANES),
    parameter integer SYM_AW  = $clog2(`KL_N_MAX / LANES),
    parameter integer LANE_W  = $clog2(LANES),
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
    input wire                   s_step_read_a,
    input wire                   s_step_read_b,
    input wire [    EDGE_AW-1:0] s_step_base_a,
    input wire [    EDGE_AW-1:0] s_step_base_b,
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
    input wire                        cn_in_valid,
    input wire                        cn_in_layered,
    input wire                        cn_in_first_pass,
    input wire                        cn_in_table_en,
    input wire                        cn_in_syn_en,
    input wire [       `KL_DEG_W-1:0] cn_in_edge,
    input wire [       `KL_DEG_W-1:0] cn_in_degree,
    input wire [  LANES*`KL_CH_W-1:0] cn_in_msg,
    input wire                        cn_out_valid,
    input wire                        cn_out_layered,
    input wire [       `KL_DEG_W-1:0] cn_out_edge,
    input wire                        cn_out_group,
    input wire                        vn_in_valid,
    input wire                        vn_in_layered,
    input wire                        vn_in_read_a,
    input wire                        vn_in_read_b,
    input wire [  LANES*`KL_CH_W-1:0] vn_in_ch,
    input wire [`KL_VDEG_W-1:0] vn_in_edge,
    input wire [`KL_VDEG_W-1:0] vn_in_degree,
    input wire                  vn_out_valid,
    input wire [`KL_VDEG_W-1:0] vn_out_edge,
    input wire                  vn_out_group,
    input wire                  vn_dec_valid,
    input wire                  vn_dec_group,
    input wire                  dec_rd_en,
    input wire [    SYM_AW-1:0] dec_rd_addr,

    // internal
    input wire                     step_take,
    input wire                     step_group,
    input wire [         NODE_W:0] node_count,
    input wire [         NODE_W:0] dec_count,
    input wire                     p1_layer,
    input wire                     p2_valid,
    input wire [              1:0] p2_kind,
    input wire                     p2_node_start,
    input wire [       LANE_W-1:0] p2_shift_lo,
    input wire [      EDGE_AW-1:0] p2_edge_addr_low,
    input wire [      EDGE_AW-1:0] p2_edge_addr_high,
    input wire [       SYM_AW-1:0] p2_sym_addr_low,
    input wire [       SYM_AW-1:0] p2_sym_addr_high,
    input wire                     p2_edge_read,
    input wire                     p2_edge_b_read,
    input wire                     p2_dec_read,
    input wire [LANES*EDGE_AW-1:0] edge_rd_addr,
    input wire [LANES*EDGE_AW-1:0] edge_b_rd_addr,
    input wire [ LANES*SYM_AW-1:0] dec_mem_rd_addr,
    input wire                     edge_wr_en,
    input wire                     edge_b_wr_en,
    input wire [LANES*EDGE_AW-1:0] edge_wr_addr,
    input wire                     dec_mem_wr_en,
    input wire [ LANES*SYM_AW-1:0] dec_mem_wr_addr
);

  `include "kl_chk_start.svh"

  localparam integer EDGE_DEPTH = EDGES / LANES;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;
  localparam [NODE_W:0] SLOTS = 1 << NODE_W;

  // step handshake
  a_step_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && s_step_valid && !s_step_ready) |=> s_step_valid && $stable(
      {
    s_step_kind,
    s_step_first_pass,
    s_step_syn,
    s_step_half,
    s_step_base,
    s_step_read_a,
    s_step_read_b,
    s_step_base_a,
    s_step_base_b,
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

  a_layer_first_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_step_valid && s_step_kind == STEP_LAYER |-> s_step_first_pass == !(s_step_read_a || s_step_read_b))
  else $error("kl_msgmem_perm: layered first pass flag disagrees with the edges read");

  // A layered step reaches the check-node lanes two cycles later than any
  // other, so no other step may follow it within two cycles.
  a_layer_not_overtaken :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      step_take && s_step_kind != STEP_LAYER |-> !p1_layer && !(p2_valid && p2_kind == STEP_LAYER))
  else $error("kl_msgmem_perm: step taken within two cycles after a layered step");

  // lane buses, where a layered step on the check-node bus meets the next one
  // on the variable-node bus
  a_one_lane_kind :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && vn_in_valid |-> cn_in_layered && vn_in_layered)
  else $error("kl_msgmem_perm: both lane kinds fed in one cycle");

  a_layer_vn_to_cn :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && vn_in_valid && vn_in_layered |-> ##2 cn_in_valid && cn_in_layered)
  else $error("kl_msgmem_perm: layered step missing on the check-node bus two cycles later");

  a_layer_cn_from_vn :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_layered |-> $past(vn_in_valid && vn_in_layered, 2) &&
      cn_in_msg == $past(vn_in_ch, 2) &&
      cn_in_first_pass == $past(!vn_in_read_a && !vn_in_read_b, 2))
  else $error("kl_msgmem_perm: layered check-node input not the variable-node input of two cycles before");

  a_layer_cn_modes :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_layered |-> cn_in_table_en && cn_in_syn_en)
  else $error("kl_msgmem_perm: layered check-node input without tables or syndrome");

  // Copy B is read for the b edges of layered steps and written with their
  // outputs. The stages between clear at a reset edge.
  a_copy_b_read :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      p2_edge_b_read == ($past(checked_rst_n) &&
                         $past(checked_rst_n && step_take && s_step_kind == STEP_LAYER &&
                               s_step_read_b, 2)))
  else $error("kl_msgmem_perm: copy B read enable not from a layered step reading b");

  a_copy_b_write :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      edge_b_wr_en == ($past(checked_rst_n) && $past(cn_out_valid && cn_out_layered)))
  else $error("kl_msgmem_perm: copy B write enable not from a layered output");

  a_copy_a_with_b :
  assert property (@(posedge clk) disable iff (!checked_rst_n) edge_b_wr_en |-> edge_wr_en)
  else $error("kl_msgmem_perm: copy B written without copy A");

  a_copy_a_read :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      p2_valid && p2_kind == STEP_LAYER |-> p2_edge_read == $past(s_step_read_a, 2))
  else $error("kl_msgmem_perm: copy A read enable of a layered step differs from read_a");

  a_cn_in_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_edge < cn_in_degree)
  else $error("kl_msgmem_perm: check-node edge outside degree");

  a_vn_in_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      vn_in_valid && !vn_in_layered |-> vn_in_edge < vn_in_degree)
  else $error("kl_msgmem_perm: variable-node edge outside degree");

  // one write source per bank and cycle
  a_one_edge_writer :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(cn_out_valid && vn_out_valid))
  else $error("kl_msgmem_perm: two edge memory writes in one cycle");

  a_one_dec_writer :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !(vn_dec_valid && cn_out_valid && cn_out_layered))
  else $error("kl_msgmem_perm: two decision memory writes in one cycle");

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

  // group bits and schedules of the lane outputs follow the nodes in issue order
  bit node_groups  [$];
  int node_degrees [$];
  bit node_layered [$];
  bit dec_groups   [$];

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      node_groups.delete();
      node_degrees.delete();
      node_layered.delete();
      dec_groups.delete();
    end else begin
      if (cn_out_valid || vn_out_valid) begin
        if (node_groups.size() == 0) begin
          $error("kl_msgmem_perm: lane output with no node outstanding");
        end else begin
          if ((cn_out_valid ? cn_out_group : vn_out_group) != node_groups[0])
            $error("kl_msgmem_perm: output group does not match its node");
          if ((cn_out_valid && cn_out_layered) != node_layered[0])
            $error("kl_msgmem_perm: output schedule does not match its node");
          if ((cn_out_valid ? int'(cn_out_edge) : int'(vn_out_edge)) == node_degrees[0] - 1) begin
            void'(node_groups.pop_front());
            void'(node_degrees.pop_front());
            void'(node_layered.pop_front());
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
        node_layered.push_back(s_step_kind == STEP_LAYER);
        if (s_step_kind == STEP_VN) dec_groups.push_back(step_group);
      end
    end
  end

  // Every edge location a step claims (its own edge, read or filled from the
  // channel) is written back exactly once before it is claimed again, and
  // nothing is left pending when the unit reports idle. The same holds for
  // the decisions of variable-node and layered steps. No read of either
  // memory may hit a word whose write is still pending.
  localparam integer SYM_DEPTH = `KL_N_MAX / LANES;

  bit pending[LANES][EDGE_DEPTH];
  bit dec_pending[LANES][SYM_DEPTH];
  int reads;
  int writes;
  int dec_claims;
  int dec_writes;

  wire p2_claim = p2_valid && p2_kind != STEP_CHECK;
  wire p2_dec_claim = p2_valid && (p2_kind == STEP_LAYER || (p2_kind == STEP_VN && p2_node_start));

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      foreach (pending[b, w]) pending[b][w] <= 1'b0;
      foreach (dec_pending[b, w]) dec_pending[b][w] <= 1'b0;
      reads      <= 0;
      writes     <= 0;
      dec_claims <= 0;
      dec_writes <= 0;
    end else begin
      for (int b = 0; b < LANES; b++) begin
        int own_word;
        int sym_word;
        own_word = (int'(p2_shift_lo) > b) ? int'(p2_edge_addr_high) : int'(p2_edge_addr_low);
        sym_word = (p2_kind == STEP_LAYER && int'(p2_shift_lo) > b) ? int'(p2_sym_addr_high) :
            int'(p2_sym_addr_low);

        // reads of other edges and of decisions
        if (p2_valid && p2_kind == STEP_LAYER && p2_edge_read &&
            pending[b][edge_rd_addr[b*EDGE_AW+:EDGE_AW]])
          $error(
              "kl_msgmem_perm: copy A bank %0d word %0d read while its write is pending",
              b,
              edge_rd_addr[b*EDGE_AW+:EDGE_AW]
          );
        if (p2_edge_b_read && pending[b][edge_b_rd_addr[b*EDGE_AW+:EDGE_AW]])
          $error(
              "kl_msgmem_perm: copy B bank %0d word %0d read while its write is pending",
              b,
              edge_b_rd_addr[b*EDGE_AW+:EDGE_AW]
          );
        if (p2_dec_read && dec_pending[b][dec_mem_rd_addr[b*SYM_AW+:SYM_AW]])
          $error(
              "kl_msgmem_perm: decision bank %0d word %0d read while its write is pending",
              b,
              dec_mem_rd_addr[b*SYM_AW+:SYM_AW]
          );
        if (dec_rd_en && !p2_dec_read && dec_pending[b][dec_rd_addr])
          $error(
              "kl_msgmem_perm: decision word %0d read out while its write is pending", dec_rd_addr
          );

        // edge writes and claims
        if (edge_wr_en) begin
          if (!pending[b][edge_wr_addr[b*EDGE_AW+:EDGE_AW]])
            $error(
                "kl_msgmem_perm: bank %0d word %0d written unread",
                b,
                edge_wr_addr[b*EDGE_AW+:EDGE_AW]
            );
          pending[b][edge_wr_addr[b*EDGE_AW+:EDGE_AW]] <= 1'b0;
        end
        if (p2_claim) begin
          if (pending[b][own_word])
            $error("kl_msgmem_perm: bank %0d word %0d read twice before its write", b, own_word);
          if (p2_kind != STEP_LAYER && int'(edge_rd_addr[b*EDGE_AW+:EDGE_AW]) != own_word)
            $error("kl_msgmem_perm: bank %0d read away from its own edge", b);
          pending[b][own_word] <= 1'b1;
        end

        // decision writes and claims
        if (dec_mem_wr_en) begin
          if (!dec_pending[b][dec_mem_wr_addr[b*SYM_AW+:SYM_AW]])
            $error(
                "kl_msgmem_perm: decision bank %0d word %0d written unclaimed",
                b,
                dec_mem_wr_addr[b*SYM_AW+:SYM_AW]
            );
          dec_pending[b][dec_mem_wr_addr[b*SYM_AW+:SYM_AW]] <= 1'b0;
        end
        if (p2_dec_claim) begin
          if (dec_pending[b][sym_word])
            $error(
                "kl_msgmem_perm: decision bank %0d word %0d claimed twice before its write",
                b,
                sym_word
            );
          dec_pending[b][sym_word] <= 1'b1;
        end
      end
      reads      <= reads + (p2_claim ? LANES : 0);
      writes     <= writes + (edge_wr_en ? LANES : 0);
      dec_claims <= dec_claims + (p2_dec_claim ? LANES : 0);
      dec_writes <= dec_writes + (dec_mem_wr_en ? LANES : 0);
      if (mm_idle && reads != writes)
        $error("kl_msgmem_perm: idle after %0d edge reads but %0d writes", reads, writes);
      if (mm_idle && dec_claims != dec_writes)
        $error(
            "kl_msgmem_perm: idle after %0d decision claims but %0d writes", dec_claims, dec_writes
        );
    end
  end

endmodule

bind kl_msgmem_perm kl_msgmem_perm_chk #(
    .LANES   (LANES),
    .EDGES   (EDGES),
    .EDGE_AW (EDGE_AW),
    .SYM_AW  (SYM_AW),
    .NODE_W  (NODE_W),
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
    .s_step_read_a    (s_step_read_a),
    .s_step_read_b    (s_step_read_b),
    .s_step_base_a    (s_step_base_a),
    .s_step_base_b    (s_step_base_b),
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
    .cn_in_layered    (cn_in_layered),
    .cn_in_first_pass (cn_in_first_pass),
    .cn_in_table_en   (cn_in_table_en),
    .cn_in_syn_en     (cn_in_syn_en),
    .cn_in_edge       (cn_in_edge),
    .cn_in_degree     (cn_in_degree),
    .cn_in_msg        (cn_in_msg),
    .cn_out_valid     (cn_out_valid),
    .cn_out_layered   (cn_out_layered),
    .cn_out_edge      (cn_out_edge),
    .cn_out_group     (cn_out_group),
    .vn_in_valid      (vn_in_valid),
    .vn_in_layered    (vn_in_layered),
    .vn_in_read_a     (vn_in_read_a),
    .vn_in_read_b     (vn_in_read_b),
    .vn_in_ch         (vn_in_ch),
    .vn_in_edge       (vn_in_edge),
    .vn_in_degree     (vn_in_degree),
    .vn_out_valid     (vn_out_valid),
    .vn_out_edge      (vn_out_edge),
    .vn_out_group     (vn_out_group),
    .vn_dec_valid     (vn_dec_valid),
    .vn_dec_group     (vn_dec_group),
    .dec_rd_en        (dec_rd_en),
    .dec_rd_addr      (dec_rd_addr),
    .step_take        (step_take),
    .step_group       (step_group),
    .node_count       (node_count),
    .dec_count        (dec_count),
    .p1_layer         (p1_valid_reg && p1_is_layer),
    .p2_valid         (p2_valid_reg),
    .p2_kind          (p2_kind_reg),
    .p2_node_start    (p2_node_start_reg),
    .p2_shift_lo      (p2_shift_lo_reg),
    .p2_edge_addr_low (p2_edge_addr_low_reg),
    .p2_edge_addr_high(p2_edge_addr_high_reg),
    .p2_sym_addr_low  (p2_sym_addr_low_reg),
    .p2_sym_addr_high (p2_sym_addr_high_reg),
    .p2_edge_read     (p2_edge_read),
    .p2_edge_b_read   (p2_edge_b_read),
    .p2_dec_read      (p2_dec_read),
    .edge_rd_addr     (edge_rd_addr),
    .edge_b_rd_addr   (edge_b_rd_addr),
    .dec_mem_rd_addr  (dec_mem_rd_addr),
    .edge_wr_en       (edge_wr_en),
    .edge_b_wr_en     (edge_b_wr_en),
    .edge_wr_addr     (edge_wr_addr),
    .dec_mem_wr_en    (dec_mem_wr_en),
    .dec_mem_wr_addr  (dec_mem_wr_addr)
);
