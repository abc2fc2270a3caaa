// Assertions for kl_cnp
module kl_cnp_chk #(
    parameter integer LANES = 16,
    parameter integer LANE_CNT_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           2:0] gf_m,
    input logic                  cn_in_valid,
    input logic                  cn_in_first_pass,
    input logic                  cn_in_table_en,
    input logic                  cn_in_syn_en,
    input logic                  cn_in_node_start,
    input logic                  cn_in_node_end,
    input logic [           3:0] cn_in_edge,
    input logic [           3:0] cn_in_degree,
    input logic                  cn_in_group,
    input logic [  GF_M_MAX-1:0] cn_in_label,
    input logic                  cn_in_layered,
    input logic                  cn_out_valid,
    input logic [           3:0] cn_out_edge,
    input logic                  cn_out_group,
    input logic                  cn_out_layered,
    input logic                  cn_out_changed,
    input logic                  cn_vdec_en,
    input logic                  cn_syn_valid,
    input logic [LANE_CNT_W-1:0] cn_active_count,
    input logic [LANE_CNT_W-1:0] syn_active_count,
    input logic                  busy,
    // internal
    input logic                  t_valid,
    input logic                  t_start,
    input logic                  t_group,
    input logic                  depart_start,
    input logic                  depart_active,
    input logic                  depart_last,
    input logic                  depart_slot,
    input logic                  table_held,
    input logic                  syn_held,
    input logic                  used_store_en,
    input logic                  in_group,
    input logic [           3:0] in_edge,
    input logic                  used_read_en,
    input logic                  combine_group,
    input logic [           3:0] combine_edge,
    input logic                  flood_out_valid,
    input logic                  late_valid
);

  `include "kl_chk_start.svh"

  localparam [LANE_CNT_W-1:0] ALL_LANES = LANE_CNT_W'(LANES);
  localparam [2:0] FIELD_M_MAX = 3'(GF_M_MAX);

  // Input bookkeeping: the open group, the previous edge, and the distance to the
  // end of the previous table group.
  logic open_reg;
  logic [3:0] edge_reg;
  logic [3:0] degree_reg;
  logic group_reg;
  logic [3:0] mode_reg;
  logic seen_group_reg;
  logic table_seen_reg;
  logic [3:0] table_degree_reg;
  logic [4:0] since_table_end_reg;
  logic last_table_en_reg;
  logic seen_edge_reg;
  logic table_arriving_reg;
  logic table_layered_reg;
  logic last_layered_reg;

  // The first pass flag may change from edge to edge of a layered row group.
  wire [3:0] in_mode = {cn_in_layered, cn_in_first_pass && !cn_in_layered, cn_in_table_en, cn_in_syn_en};
  wire in_mode_changed = in_mode != mode_reg;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      open_reg <= 1'b0;
      seen_group_reg <= 1'b0;
      table_seen_reg <= 1'b0;
      since_table_end_reg <= '0;
      seen_edge_reg <= 1'b0;
      table_arriving_reg <= 1'b0;
    end else begin
      if (since_table_end_reg != 5'd31) since_table_end_reg <= since_table_end_reg + 5'd1;
      if (cn_in_valid) begin
        open_reg <= !cn_in_node_end;
        edge_reg <= cn_in_edge;
        degree_reg <= cn_in_degree;
        group_reg <= cn_in_group;
        mode_reg <= in_mode;
        last_table_en_reg <= cn_in_table_en;
        last_layered_reg <= cn_in_layered;
        seen_edge_reg <= 1'b1;
        if (cn_in_node_start) seen_group_reg <= 1'b1;
        if (cn_in_table_en) table_arriving_reg <= !cn_in_node_end;
        if (cn_in_node_end && cn_in_table_en) begin
          table_seen_reg <= 1'b1;
          table_degree_reg <= cn_in_degree;
          table_layered_reg <= cn_in_layered;
          since_table_end_reg <= 5'd1;
        end
      end
    end
  end

  // row group protocol on the inputs
  a_degree_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_degree >= 4'd4 && cn_in_degree <= 4'd12)
  else $error("kl_cnp: degree %0d outside 4 to 12", cn_in_degree);

  a_edge_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_edge < cn_in_degree)
  else $error("kl_cnp: edge %0d of degree %0d", cn_in_edge, cn_in_degree);

  a_start_flag :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_node_start == (cn_in_edge == cn_in_degree - 4'd1))
  else $error("kl_cnp: node_start does not mark edge d - 1");

  a_end_flag :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid |-> cn_in_node_end == (cn_in_edge == 4'd0))
  else $error("kl_cnp: node_end does not mark edge 0");

  a_reverse_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && open_reg |-> !cn_in_node_start && cn_in_edge == edge_reg - 4'd1
      && cn_in_degree == degree_reg && cn_in_group == group_reg && !in_mode_changed)
  else $error("kl_cnp: edge %0d does not follow edge %0d of its row group", cn_in_edge, edge_reg);

  a_group_toggles :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_node_start && seen_group_reg |-> cn_in_group != group_reg)
  else $error("kl_cnp: group bit did not toggle");

  a_label_nonzero :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cn_in_valid |-> cn_in_label != '0)
  else $error("kl_cnp: label 0");

  a_field_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_syn_en |-> gf_m >= 3'd2 && gf_m <= FIELD_M_MAX)
  else $error("kl_cnp: GF order %0d", gf_m);

  // Labels lie in the job's field. Only the syndrome reads gf_m, so the
  // field is checked on syndrome edges, where it must already be the job's.
  a_label_in_field :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_syn_en && gf_m >= 3'd2 && gf_m <= FIELD_M_MAX
      |-> (cn_in_label >> gf_m) == '0)
  else $error("kl_cnp: label %0d outside GF(2^%0d)", cn_in_label, gf_m);

  // A layered step always runs the check node and the syndrome.
  a_layered_mode :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_layered |-> cn_in_table_en && cn_in_syn_en)
  else $error("kl_cnp: layered edge without the table or the syndrome enable");

  a_field_stable :
  assert property (@(posedge clk) disable iff (!checked_rst_n) $changed(gf_m) |-> !syn_held)
  else $error("kl_cnp: gf_m changed while the lanes were busy");

  // The table datapath is switched on or off only while it is empty.
  a_table_mode_empty :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && seen_edge_reg && cn_in_table_en != last_table_en_reg |-> !table_held)
  else $error("kl_cnp: table_en changed while table groups were in the lane");

  a_layered_mode_empty :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && seen_edge_reg && cn_in_layered != last_layered_reg |-> !table_held)
  else $error("kl_cnp: schedule changed while table groups were in the lane");

  // Bubbles where the degree drops: a table group must not complete its arrival
  // before the previous table group has had its degree in cycles to leave.
  a_degree_drop_bubbles :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_in_valid && cn_in_node_end && cn_in_table_en && table_seen_reg
      |-> since_table_end_reg >= {1'b0, table_degree_reg})
  else
    $error(
        "kl_cnp: row group ends %0d cycles after one of degree %0d",
        since_table_end_reg,
        table_degree_reg
    );

  // The lanes drain within d + 2 cycles of the last table edge, edge 0 of a
  // group of degree d: CH2MSG, then d departure steps from the cycle edge 0 is
  // in CN_MUL, and the last CN_INV. A layered group takes one more for VN_DEC.
  // A longer tail means a register enabled with nothing left to do.
  wire [4:0] drain_cycles = {1'b0, table_degree_reg} + (table_layered_reg ? 5'd3 : 5'd2);

  a_drain :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      table_seen_reg && !table_arriving_reg && !(cn_in_valid && cn_in_table_en)
      && since_table_end_reg > drain_cycles |-> cn_active_count == '0)
  else $error("kl_cnp: lanes enabled %0d cycles after a row group of degree %0d ended",
              since_table_end_reg, table_degree_reg);

  // A lane holds at most two row groups: a group starts writing its slot only when
  // the group that used the slot before has left.
  a_two_groups :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      t_valid && t_start |-> !(depart_active && depart_slot == t_group))
  else $error("kl_cnp: row group overwrites slot %0d before it has left", t_group);

  // A group starts to leave as its edge 0 reaches CN_MUL and never waits, so the
  // group before it must be in its last step by then.
  a_one_leaving :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      depart_start |-> !depart_active || depart_last)
  else $error("kl_cnp: row group starts to leave while the one before it is leaving");

  // Every entry of the layered store is read exactly once after it is
  // written: never overwritten before its departure reads it, which may be in
  // the cycle of the new write, and never read unwritten.
  logic [23:0] used_pending_reg;
  wire [4:0] used_write_entry = {1'b0, in_edge} + (in_group ? 5'd12 : 5'd0);
  wire [4:0] used_read_entry = {1'b0, combine_edge} + (combine_group ? 5'd12 : 5'd0);
  wire [23:0] used_write_mask = used_store_en ? 24'd1 << used_write_entry : '0;
  wire [23:0] used_read_mask = used_read_en ? 24'd1 << used_read_entry : '0;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) used_pending_reg <= '0;
    else used_pending_reg <= (used_pending_reg & ~used_read_mask) | used_write_mask;
  end

  a_used_entry_read_first :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (used_write_mask & used_pending_reg & ~used_read_mask) == '0)
  else $error("kl_cnp: layered edge %0d overwrites slot %0d before it was read", in_edge, in_group);

  a_used_entry_written :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (used_read_mask & ~used_pending_reg) == '0)
  else $error("kl_cnp: layered edge %0d of slot %0d read before it was written", combine_edge,
              combine_group);

  // A layered output carries c2v and the new decision, one cycle after the
  // VN_DEC lookup, and never meets a flooding output.
  a_layered_after_lookup :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && cn_vdec_en |=> cn_out_valid && cn_out_layered)
  else $error("kl_cnp: VN_DEC lookup without a layered output after it");

  a_layered_from_lookup :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_out_layered |-> cn_out_valid && $past(cn_vdec_en))
  else $error("kl_cnp: layered output without its VN_DEC lookup");

  a_changed_with_output :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_out_changed |-> cn_out_valid && cn_out_layered)
  else $error("kl_cnp: decision change flag without a layered output");

  a_outputs_apart :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(flood_out_valid && late_valid))
  else $error("kl_cnp: flooding and layered outputs in one cycle");

  // outputs in forward edge order
  logic out_seen_reg;
  logic [3:0] out_edge_reg;
  logic out_group_reg;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      out_seen_reg <= 1'b0;
    end else if (cn_out_valid) begin
      out_seen_reg  <= 1'b1;
      out_edge_reg  <= cn_out_edge;
      out_group_reg <= cn_out_group;
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_out_valid && out_seen_reg && cn_out_edge != 4'd0
      |-> cn_out_edge == out_edge_reg + 4'd1 && cn_out_group == out_group_reg)
  else $error("kl_cnp: output edge %0d follows edge %0d", cn_out_edge, out_edge_reg);

  a_out_edge_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cn_out_valid |-> cn_out_edge < 4'd12)
  else $error("kl_cnp: output edge %0d", cn_out_edge);

  // one syndrome report per row group, two cycles after its last edge
  a_syn_report :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && cn_in_valid && cn_in_syn_en && cn_in_node_end |-> ##2 cn_syn_valid)
  else $error("kl_cnp: syndrome not reported");

  a_syn_only_reported :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cn_syn_valid |-> $past(
      cn_in_valid && cn_in_syn_en && cn_in_node_end, 2
  ))
  else $error("kl_cnp: syndrome reported without a row group end");

  // activity
  a_active_count :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_active_count == '0 || cn_active_count == ALL_LANES)
  else $error("kl_cnp: cn_active_count %0d", cn_active_count);

  a_syn_active_count :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      syn_active_count == '0 || syn_active_count == ALL_LANES)
  else $error("kl_cnp: syn_active_count %0d", syn_active_count);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      !busy |-> cn_active_count == '0 && syn_active_count == '0 && !cn_out_valid && !cn_syn_valid)
  else $error("kl_cnp: activity while not busy");

  a_no_output_when_idle :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cn_out_valid |-> busy)
  else $error("kl_cnp: output while not busy");

  a_reset_state :
  assert property (@(posedge clk)
      reset_seen && !rst_n |=> !cn_out_valid && !cn_syn_valid && !table_held && !syn_held
      && !cn_vdec_en)
  else $error("kl_cnp: output or busy after reset");

endmodule

bind kl_cnp kl_cnp_chk #(
    .LANES     (LANES),
    .LANE_CNT_W(LANE_CNT_W),
    .GF_M_MAX  (GF_M_MAX)
) u_kl_cnp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .gf_m            (gf_m),
    .cn_in_valid     (cn_in_valid),
    .cn_in_first_pass(cn_in_first_pass),
    .cn_in_table_en  (cn_in_table_en),
    .cn_in_syn_en    (cn_in_syn_en),
    .cn_in_node_start(cn_in_node_start),
    .cn_in_node_end  (cn_in_node_end),
    .cn_in_edge      (cn_in_edge),
    .cn_in_degree    (cn_in_degree),
    .cn_in_group     (cn_in_group),
    .cn_in_label     (cn_in_label),
    .cn_in_layered   (cn_in_layered),
    .cn_out_valid    (cn_out_valid),
    .cn_out_edge     (cn_out_edge),
    .cn_out_group    (cn_out_group),
    .cn_out_layered  (cn_out_layered),
    .cn_out_changed  (cn_out_changed),
    .cn_vdec_en      (cn_vdec_en),
    .cn_syn_valid    (cn_syn_valid),
    .cn_active_count (cn_active_count),
    .syn_active_count(syn_active_count),
    .busy            (busy),
    .t_valid         (t_valid_reg),
    .t_start         (t_start_reg),
    .t_group         (t_group_reg),
    .depart_start    (depart_start),
    .depart_active   (depart_active_reg),
    .depart_last     (depart_last),
    .depart_slot     (depart_slot_reg),
    .table_held      (table_held),
    .syn_held        (syn_held),
    .used_store_en   (used_store_en),
    .in_group        (in_group_reg),
    .in_edge         (in_edge_reg),
    .used_read_en    (used_read_en),
    .combine_group   (combine_group_reg),
    .combine_edge    (combine_edge_reg),
    .flood_out_valid (out_valid_reg && !out_layered_reg),
    .late_valid      (late_valid_reg)
);
