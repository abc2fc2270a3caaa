`include "kl_defs.vh"

// Step stream of one decoder pass. At a profile change we walk the circulant
// lists once and keep, per row, its last row-order index and degree, and per
// column its first column-order index and degree. A pass then walks these
// tables node by node and group by group, looks each circulant up through list
// port A and issues one step a cycle, with d - d' empty cycles before a node
// whose degree d' is below the previous node's d. A layer is a pass over the
// one row pass_layer, whose steps also name the other edges of their column.
module kl_iter_ctl_steps #(
    parameter integer LANES   = 16,
    parameter integer EDGE_AW = 9,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // profile of the job
    input wire [`KL_SLOT_W-1:0] job_slot,
    input wire [`KL_CIRC_W-1:0] job_ncirc,
    input wire [  `KL_MB_W-1:0] job_mb,
    input wire [  `KL_NB_W-1:0] job_nb,
    input wire [   `KL_Z_W-1:0] job_z,
    input wire                  job_half,

    // list tables
    input  wire build_start,
    output wire build_done,

    // pass control
    input  wire                 pass_start,
    input  wire [          1:0] pass_kind,
    input  wire [`KL_ROW_W-1:0] pass_layer,
    // a layer of iteration 1 reads only the other edges written before it
    input  wire                 pass_first,
    input  wire                 pass_syn,
    input  wire                 pass_stop,
    output wire                 pass_issued,

    // list port A of kl_profile_tbl
    output wire [     `KL_SLOT_W-1:0] list_a_slot,
    output wire [     `KL_CIRC_W-1:0] list_a_index,
    // the row field of the list entries is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KL_COL_ENTRY_W-1:0] list_a_col_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // steps
    output wire                   m_step_valid,
    input  wire                   m_step_ready,
    output wire [            1:0] m_step_kind,
    output wire                   m_step_first_pass,
    output wire                   m_step_syn,
    output wire                   m_step_half,
    output wire [    EDGE_AW-1:0] m_step_base,
    output wire                   m_step_read_a,
    output wire                   m_step_read_b,
    output wire [    EDGE_AW-1:0] m_step_base_a,
    output wire [    EDGE_AW-1:0] m_step_base_b,
    output wire [  `KL_COL_W-1:0] m_step_col,
    output wire [`KL_SHIFT_W-1:0] m_step_shift,
    output wire [GF_M_MAX-1:0] m_step_label,
    output wire [    `KL_Z_W-1:0] m_step_z,
    output wire [    `KL_Z_W-1:0] m_step_z0,
    output wire                   m_step_node_start,
    output wire                   m_step_node_end,
    output wire [  `KL_DEG_W-1:0] m_step_edge,
    output wire [  `KL_DEG_W-1:0] m_step_degree
);

  localparam integer LANE_W = $clog2(LANES);
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_LAYER = 2'd3;
  localparam integer ROWS = `KL_MB_MAX;
  localparam integer COLS = `KL_NB_MAX;
  localparam [`KL_Z_W-1:0] GROUP_STEP = LANES[`KL_Z_W-1:0];
  localparam integer BLOCK_W = `KL_Z_W - LANE_W;
  localparam integer BASE_W = ((`KL_CIRC_W + BLOCK_W > EDGE_AW) ? `KL_CIRC_W + BLOCK_W : EDGE_AW) + 1;

  // ---------------------------------------------------------------------
  // List tables

  reg                   build_active_reg;
  reg                   build_done_reg;
  reg  [`KL_CIRC_W-1:0] build_index_reg;
  reg  [ `KL_ROW_W-1:0] build_row_reg;
  reg  [ `KL_COL_W-1:0] build_col_reg;
  wire [`KL_CIRC_W-1:0] row_last_mem                                                    [0:ROWS-1];
  wire [ `KL_DEG_W-1:0] row_degree_mem                                                  [0:ROWS-1];
  wire [`KL_CIRC_W-1:0] col_first_mem                                                   [0:COLS-1];
  wire [`KL_VDEG_W-1:0] col_degree_mem                                                  [0:COLS-1];

  wire                  build_row_last = list_a_row_entry[`KL_RE_LAST_BIT];
  wire                  build_col_first = list_a_col_entry[`KL_CE_FIRST_BIT];
  wire [ `KL_DEG_W-1:0] entry_row_degree = list_a_row_entry[`KL_RE_DEG_LSB+:`KL_DEG_W];
  wire [`KL_VDEG_W-1:0] entry_col_degree = list_a_col_entry[`KL_CE_DEG_LSB+:`KL_VDEG_W];
  wire                  build_last = (build_index_reg == job_ncirc - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      build_active_reg <= 1'b0;
      build_done_reg   <= 1'b0;
      build_index_reg  <= {`KL_CIRC_W{1'b0}};
      build_row_reg    <= {`KL_ROW_W{1'b0}};
      build_col_reg    <= {`KL_COL_W{1'b0}};
    end else begin
      build_done_reg <= 1'b0;
      if (build_start) begin
        build_active_reg <= 1'b1;
        build_index_reg  <= {`KL_CIRC_W{1'b0}};
        build_row_reg    <= {`KL_ROW_W{1'b0}};
        build_col_reg    <= {`KL_COL_W{1'b0}};
      end else if (build_active_reg) begin
        build_index_reg <= build_index_reg + 1'b1;
        if (build_row_last) build_row_reg <= build_row_reg + 1'b1;
        if (build_col_first) build_col_reg <= build_col_reg + 1'b1;
        if (build_last) begin
          build_active_reg <= 1'b0;
          build_done_reg   <= 1'b1;
        end
      end
    end
  end

  // list copies, one gate per table and one per entry under it
  wire row_write = build_active_reg && build_row_last;
  wire col_write = build_active_reg && build_col_first;
  wire row_table_clk;
  wire col_table_clk;

  kl_clock_gate u_row_gate (
      .clk    (clk),
      .en     (row_write),
      .test_en(test_en),
      .gclk   (row_table_clk)
  );

  kl_clock_gate u_col_gate (
      .clk    (clk),
      .en     (col_write),
      .test_en(test_en),
      .gclk   (col_table_clk)
  );

  genvar entry;
  generate
    for (entry = 0; entry < ROWS; entry = entry + 1) begin : g_row
      localparam [`KL_ROW_W-1:0] ROW_ID = entry;
      reg [`KL_CIRC_W-1:0] last_reg;
      reg [`KL_DEG_W-1:0] degree_reg;
      wire entry_clk;

      kl_clock_gate u_entry_gate (
          .clk    (row_table_clk),
          .en     (row_write && (build_row_reg == ROW_ID)),
          .test_en(test_en),
          .gclk   (entry_clk)
      );

      always @(posedge entry_clk) begin
        last_reg   <= build_index_reg;
        degree_reg <= entry_row_degree;
      end

      assign row_last_mem[entry]   = last_reg;
      assign row_degree_mem[entry] = degree_reg;
    end

    for (entry = 0; entry < COLS; entry = entry + 1) begin : g_col
      localparam [`KL_COL_W-1:0] COL_ID = entry;
      reg [`KL_CIRC_W-1:0] first_reg;
      reg [`KL_VDEG_W-1:0] degree_reg;
      wire entry_clk;

      kl_clock_gate u_entry_gate (
          .clk    (col_table_clk),
          .en     (col_write && (build_col_reg == COL_ID)),
          .test_en(test_en),
          .gclk   (entry_clk)
      );

      always @(posedge entry_clk) begin
        first_reg  <= build_index_reg;
        degree_reg <= entry_col_degree;
      end

      assign col_first_mem[entry]  = first_reg;
      assign col_degree_mem[entry] = degree_reg;
    end
  endgenerate

  assign build_done = build_done_reg;

  // ---------------------------------------------------------------------
  // Walker

  wire advance;
  reg walk_active_reg;
  reg walk_stop_reg;
  reg [1:0] walk_kind_reg;
  reg walk_first_reg;
  reg walk_syn_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`KL_NB_W-1:0] walk_node_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`KL_Z_W-1:0] walk_z0_reg;
  reg [`KL_CIRC_W-1:0] walk_index_reg;
  reg [`KL_DEG_W-1:0] walk_edge_reg;
  reg [`KL_DEG_W-1:0] walk_degree_reg;
  reg [`KL_DEG_W-1:0] walk_bubbles_reg;

  wire walk_vn = (walk_kind_reg == STEP_VN);
  wire walk_layer = (walk_kind_reg == STEP_LAYER);
  wire pass_vn = (pass_kind == STEP_VN);
  wire pass_layered = (pass_kind == STEP_LAYER);
  wire [`KL_DEG_W-1:0] walk_edge_last = walk_degree_reg - 1'b1;
  wire walk_edge_zero = (walk_edge_reg == {`KL_DEG_W{1'b0}});
  wire walk_node_start = walk_vn ? walk_edge_zero : (walk_edge_reg == walk_edge_last);
  wire walk_node_end = walk_vn ? (walk_edge_reg == walk_edge_last) : walk_edge_zero;
  wire [`KL_Z_W-1:0] walk_z0_next = walk_z0_reg + GROUP_STEP;
  wire walk_group_last = (walk_z0_next == job_z);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KL_NB_W-1:0] walk_node_next = walk_node_reg + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_node_last = walk_layer || (walk_vn ? (walk_node_next == job_nb) :
      (walk_node_next == {1'b0, job_mb}));
  wire walk_stopping = pass_stop || walk_stop_reg;
  wire walk_gap = (walk_bubbles_reg != {`KL_DEG_W{1'b0}});
  wire walk_boundary = walk_gap || walk_node_start;
  wire walk_emit = walk_active_reg && !walk_gap && !(walk_stopping && walk_node_start);

  // first edge of a node from the tables: {circulant, degree}
  wire [`KL_COL_W-1:0] this_index = walk_node_reg[`KL_COL_W-1:0];
  wire [`KL_COL_W-1:0] next_index = walk_node_next[`KL_COL_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KL_CIRC_W+`KL_DEG_W-1:0] this_node = walk_vn ?
      {col_first_mem[this_index], 2'b00, col_degree_mem[this_index]} :
      {row_last_mem[this_index[`KL_ROW_W-1:0]], row_degree_mem[this_index[`KL_ROW_W-1:0]]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KL_CIRC_W+`KL_DEG_W-1:0] next_node = walk_vn ?
      {col_first_mem[next_index], 2'b00, col_degree_mem[next_index]} :
      {row_last_mem[next_index[`KL_ROW_W-1:0]], row_degree_mem[next_index[`KL_ROW_W-1:0]]};
  wire [`KL_ROW_W-1:0] first_row = pass_layered ? pass_layer : {`KL_ROW_W{1'b0}};
  wire [`KL_CIRC_W+`KL_DEG_W-1:0] first_node = pass_vn ?
      {col_first_mem[0], 2'b00, col_degree_mem[0]} :
      {row_last_mem[first_row], row_degree_mem[first_row]};
  wire [`KL_DEG_W-1:0] next_degree = next_node[`KL_DEG_W-1:0];
  wire [`KL_DEG_W-1:0] first_degree = first_node[`KL_DEG_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_active_reg  <= 1'b0;
      walk_stop_reg    <= 1'b0;
      walk_bubbles_reg <= {`KL_DEG_W{1'b0}};
    end else begin
      if (pass_start) begin
        walk_active_reg  <= 1'b1;
        walk_stop_reg    <= 1'b0;
        walk_bubbles_reg <= {`KL_DEG_W{1'b0}};
      end else if (walk_active_reg) begin
        if (pass_stop) walk_stop_reg <= 1'b1;

        // an abort ends the pass at the next node boundary
        if (walk_stopping && walk_boundary) begin
          walk_active_reg <= 1'b0;
        end else if (advance && walk_gap) begin
          walk_bubbles_reg <= walk_bubbles_reg - 1'b1;
        end else if (advance && walk_node_end) begin
          if (walk_stopping || (walk_group_last && walk_node_last)) begin
            walk_active_reg <= 1'b0;
          end else if (walk_group_last && next_degree < walk_degree_reg) begin
            walk_bubbles_reg <= walk_degree_reg - next_degree;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      walk_kind_reg   <= pass_kind;
      walk_first_reg  <= pass_first;
      walk_syn_reg    <= pass_syn;
      walk_node_reg   <= {{(`KL_NB_W - `KL_ROW_W) {1'b0}}, first_row};
      walk_z0_reg     <= {`KL_Z_W{1'b0}};
      walk_index_reg  <= first_node[`KL_DEG_W+:`KL_CIRC_W];
      walk_degree_reg <= first_degree;
      walk_edge_reg   <= pass_vn ? {`KL_DEG_W{1'b0}} : first_degree - 1'b1;
    end else if (advance && walk_emit) begin
      if (!walk_node_end) begin
        walk_index_reg <= walk_vn ? walk_index_reg + 1'b1 : walk_index_reg - 1'b1;
        walk_edge_reg  <= walk_vn ? walk_edge_reg + 1'b1 : walk_edge_reg - 1'b1;
      end else if (!walk_group_last) begin
        walk_z0_reg    <= walk_z0_next;
        walk_index_reg <= this_node[`KL_DEG_W+:`KL_CIRC_W];
        walk_edge_reg  <= walk_vn ? {`KL_DEG_W{1'b0}} : walk_edge_last;
      end else begin
        walk_node_reg   <= walk_node_next;
        walk_z0_reg     <= {`KL_Z_W{1'b0}};
        walk_index_reg  <= next_node[`KL_DEG_W+:`KL_CIRC_W];
        walk_degree_reg <= next_degree;
        walk_edge_reg   <= walk_vn ? {`KL_DEG_W{1'b0}} : next_degree - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stage 1: list lookup

  reg                  s1_valid_reg;
  reg [           1:0] s1_kind_reg;
  reg                  s1_first_reg;
  reg                  s1_syn_reg;
  reg [`KL_CIRC_W-1:0] s1_index_reg;
  reg [   `KL_Z_W-1:0] s1_z0_reg;
  reg                  s1_node_start_reg;
  reg                  s1_node_end_reg;
  reg [ `KL_DEG_W-1:0] s1_edge_reg;
  reg [ `KL_DEG_W-1:0] s1_degree_reg;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else if (advance) s1_valid_reg <= walk_emit;
  end

  always @(posedge clk) begin
    if (advance && walk_emit) begin
      s1_kind_reg       <= walk_kind_reg;
      s1_first_reg      <= walk_first_reg;
      s1_syn_reg        <= walk_syn_reg;
      s1_index_reg      <= walk_index_reg;
      s1_z0_reg         <= walk_z0_reg;
      s1_node_start_reg <= walk_node_start;
      s1_node_end_reg   <= walk_node_end;
      s1_edge_reg       <= walk_edge_reg;
      s1_degree_reg     <= walk_degree_reg;
    end
  end

  assign list_a_slot  = job_slot;
  assign list_a_index = build_active_reg ? build_index_reg : s1_index_reg;

  wire                   s1_vn = (s1_kind_reg == STEP_VN);

  // other edges of a layered step, every one read after iteration 1
  wire s1_layer = (s1_kind_reg == STEP_LAYER);
  wire entry_vdeg3 = list_a_row_entry[`KL_RE_VDEG3_BIT];
  wire entry_read_a = s1_first_reg ? list_a_row_entry[`KL_RE_AVAIL_A_BIT] : 1'b1;
  wire entry_read_b = s1_first_reg ? list_a_row_entry[`KL_RE_AVAIL_B_BIT] : entry_vdeg3;
  wire s1_read_a = s1_layer && entry_read_a;
  wire s1_read_b = s1_layer && entry_read_b;

  // ---------------------------------------------------------------------
  // Stage 2: circulant fields

  reg                    s2_valid_reg;
  reg  [            1:0] s2_kind_reg;
  reg                    s2_first_reg;
  reg                    s2_syn_reg;
  reg  [ `KL_CIRC_W-1:0] s2_circ_reg;
  reg  [  `KL_COL_W-1:0] s2_col_reg;
  reg  [`KL_SHIFT_W-1:0] s2_shift_reg;
  reg  [GF_M_MAX-1:0] s2_label_reg;
  reg  [    `KL_Z_W-1:0] s2_z0_reg;
  reg                    s2_node_start_reg;
  reg                    s2_node_end_reg;
  reg  [  `KL_DEG_W-1:0] s2_edge_reg;
  reg  [  `KL_DEG_W-1:0] s2_degree_reg;
  reg                    s2_read_a_reg;
  reg                    s2_read_b_reg;
  reg  [ `KL_CIRC_W-1:0] s2_other_a_reg;
  reg  [ `KL_CIRC_W-1:0] s2_other_b_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else if (advance) s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (advance && s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_first_reg <= s1_layer ? !(s1_read_a || s1_read_b) : s1_first_reg;
      s2_syn_reg <= s1_syn_reg;
      s2_read_a_reg <= s1_read_a;
      s2_read_b_reg <= s1_read_b;
      s2_other_a_reg <= s1_layer ? list_a_row_entry[`KL_RE_OTHER_A_LSB+:`KL_CIRC_W] :
          {`KL_CIRC_W{1'b0}};
      s2_other_b_reg <= s1_layer ? list_a_row_entry[`KL_RE_OTHER_B_LSB+:`KL_CIRC_W] :
          {`KL_CIRC_W{1'b0}};
      s2_circ_reg <= s1_vn ? list_a_col_entry[`KL_CE_CIRC_LSB+:`KL_CIRC_W] : s1_index_reg;
      s2_col_reg        <= s1_vn ? list_a_col_entry[`KL_CE_COL_LSB+:`KL_COL_W] :
          list_a_row_entry[`KL_RE_COL_LSB+:`KL_COL_W];
      s2_shift_reg      <= s1_vn ? list_a_col_entry[`KL_CE_SHIFT_LSB+:`KL_SHIFT_W] :
          list_a_row_entry[`KL_RE_SHIFT_LSB+:`KL_SHIFT_W];
      s2_label_reg      <= s1_vn ? list_a_col_entry[`KL_CE_LABEL_LSB+:GF_M_MAX] :
          list_a_row_entry[`KL_RE_LABEL_LSB+:GF_M_MAX];
      s2_z0_reg <= s1_z0_reg;
      s2_node_start_reg <= s1_node_start_reg;
      s2_node_end_reg <= s1_node_end_reg;
      s2_edge_reg <= s1_edge_reg;
      s2_degree_reg <= s1_degree_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: step register with the edge memory base of the circulant

  reg s3_valid_reg;
  reg [1:0] s3_kind_reg;
  reg s3_first_reg;
  reg s3_syn_reg;
  reg [EDGE_AW-1:0] s3_base_reg;
  reg [`KL_COL_W-1:0] s3_col_reg;
  reg [`KL_SHIFT_W-1:0] s3_shift_reg;
  reg [GF_M_MAX-1:0] s3_label_reg;
  reg [`KL_Z_W-1:0] s3_z0_reg;
  reg s3_node_start_reg;
  reg s3_node_end_reg;
  reg [`KL_DEG_W-1:0] s3_edge_reg;
  reg [`KL_DEG_W-1:0] s3_degree_reg;
  reg s3_read_a_reg;
  reg s3_read_b_reg;
  reg [EDGE_AW-1:0] s3_base_a_reg;
  reg [EDGE_AW-1:0] s3_base_b_reg;

  wire [BLOCK_W-1:0] block_words = job_z[`KL_Z_W-1:LANE_W];
  // the base fits EDGE_AW because C Z is at most EDGES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BASE_W-1:0] circ_base = {{(BASE_W - `KL_CIRC_W) {1'b0}}, s2_circ_reg} *
  /* verilator lint_on UNUSEDSIGNAL */
  {{(BASE_W - BLOCK_W) {1'b0}}, block_words};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BASE_W-1:0] other_a_base = {{(BASE_W - `KL_CIRC_W) {1'b0}}, s2_other_a_reg} *
  {{(BASE_W - BLOCK_W) {1'b0}}, block_words};
  wire [BASE_W-1:0] other_b_base = {{(BASE_W - `KL_CIRC_W) {1'b0}}, s2_other_b_reg} *
  {{(BASE_W - BLOCK_W) {1'b0}}, block_words};
  /* verilator lint_on UNUSEDSIGNAL */

  assign advance = !s3_valid_reg || m_step_ready;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else if (advance) s3_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (advance && s2_valid_reg) begin
      s3_kind_reg       <= s2_kind_reg;
      s3_first_reg      <= s2_first_reg;
      s3_syn_reg        <= s2_syn_reg;
      s3_base_reg       <= circ_base[EDGE_AW-1:0];
      s3_col_reg        <= s2_col_reg;
      s3_shift_reg      <= s2_shift_reg;
      s3_label_reg      <= s2_label_reg;
      s3_z0_reg         <= s2_z0_reg;
      s3_node_start_reg <= s2_node_start_reg;
      s3_node_end_reg   <= s2_node_end_reg;
      s3_edge_reg       <= s2_edge_reg;
      s3_degree_reg     <= s2_degree_reg;
      s3_read_a_reg     <= s2_read_a_reg;
      s3_read_b_reg     <= s2_read_b_reg;
      s3_base_a_reg     <= other_a_base[EDGE_AW-1:0];
      s3_base_b_reg     <= other_b_base[EDGE_AW-1:0];
    end
  end

  assign m_step_valid = s3_valid_reg;
  assign m_step_kind = s3_kind_reg;
  assign m_step_first_pass = s3_first_reg;
  assign m_step_syn = s3_syn_reg;
  assign m_step_half = job_half;
  assign m_step_base = s3_base_reg;
  assign m_step_read_a = s3_read_a_reg;
  assign m_step_read_b = s3_read_b_reg;
  assign m_step_base_a = s3_base_a_reg;
  assign m_step_base_b = s3_base_b_reg;
  assign m_step_col = s3_col_reg;
  assign m_step_shift = s3_shift_reg;
  assign m_step_label = s3_label_reg;
  assign m_step_z = job_z;
  assign m_step_z0 = s3_z0_reg;
  assign m_step_node_start = s3_node_start_reg;
  assign m_step_node_end = s3_node_end_reg;
  assign m_step_edge = s3_edge_reg;
  assign m_step_degree = s3_degree_reg;


  assign pass_issued = !walk_active_reg && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg;

endmodule
