`include "kl_defs.vh"

// Edge, decision and channel memory access for the decoder lanes. A step reads
// one word in every bank, where a check-node step at shift s reads word w or
// w + 1 of its block and rotates by s mod LANES to bring the banks into lane
// order, and reaches the lanes four cycles after it was accepted. A layered step
// reads both edge copies, the channel and the decisions through that permutation,
// goes to the variable-node lanes first and to the check-node lanes two cycles
// later. The addresses and rotation of every edge are kept in a ring of node
// records, and the lane outputs are written back through the inverse rotation.
module kl_msgmem_perm #(
    parameter integer LANES   = 16,
    parameter integer EDGES   = 6144,
    parameter integer MSG_W   = 5,
    parameter integer EDGE_AW = $clog2(EDGES / LANES),
    parameter integer SYM_AW  = $clog2(`KL_N_MAX / LANES),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // step stream from kl_iter_ctl
    input  wire                   s_step_valid,
    output wire                   s_step_ready,
    input  wire [            1:0] s_step_kind,
    input  wire                   s_step_first_pass,
    input  wire                   s_step_syn,
    input  wire                   s_step_half,
    input  wire [    EDGE_AW-1:0] s_step_base,
    input  wire                   s_step_read_a,
    input  wire                   s_step_read_b,
    input  wire [    EDGE_AW-1:0] s_step_base_a,
    input  wire [    EDGE_AW-1:0] s_step_base_b,
    input  wire [  `KL_COL_W-1:0] s_step_col,
    input  wire [`KL_SHIFT_W-1:0] s_step_shift,
    input  wire [GF_M_MAX-1:0] s_step_label,
    // Z and z0 are multiples of LANES
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `KL_Z_W-1:0] s_step_z,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `KL_Z_W-1:0] s_step_z0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_step_node_start,
    input  wire                   s_step_node_end,
    input  wire [  `KL_DEG_W-1:0] s_step_edge,
    input  wire [  `KL_DEG_W-1:0] s_step_degree,
    output wire                   mm_idle,

    // channel memory read port in kl_frontend
    output wire [         LANES-1:0] ch_rd_en,
    output wire                      ch_rd_half,
    output wire [  LANES*SYM_AW-1:0] ch_rd_addr,
    input  wire [LANES*`KL_CH_W-1:0] ch_rd_data,

    // check-node lanes
    output wire                       cn_in_valid,
    output wire                       cn_in_layered,
    output wire                       cn_in_first_pass,
    output wire                       cn_in_table_en,
    output wire                       cn_in_syn_en,
    output wire                       cn_in_node_start,
    output wire                       cn_in_node_end,
    output wire [      `KL_DEG_W-1:0] cn_in_edge,
    output wire [      `KL_DEG_W-1:0] cn_in_degree,
    output wire                       cn_in_group,
    output wire [    GF_M_MAX-1:0] cn_in_label,
    output wire [ LANES*`KL_CH_W-1:0] cn_in_msg,
    output wire [LANES*GF_M_MAX-1:0] cn_in_dec,
    input  wire                       cn_out_valid,
    input  wire [      `KL_DEG_W-1:0] cn_out_edge,
    // output group bits are checked against the records only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       cn_out_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    LANES*MSG_W-1:0] cn_out_msg,
    input  wire                       cn_out_layered,
    input  wire [LANES*GF_M_MAX-1:0] cn_out_dec,

    // variable-node lanes
    output wire                       vn_in_valid,
    output wire                       vn_in_layered,
    output wire                       vn_in_read_a,
    output wire                       vn_in_read_b,
    output wire                       vn_in_node_start,
    output wire                       vn_in_node_end,
    output wire [     `KL_VDEG_W-1:0] vn_in_edge,
    output wire [     `KL_VDEG_W-1:0] vn_in_degree,
    output wire                       vn_in_group,
    output wire [    LANES*MSG_W-1:0] vn_in_msg,
    output wire [    LANES*MSG_W-1:0] vn_in_msg_b,
    output wire [ LANES*`KL_CH_W-1:0] vn_in_ch,
    input  wire                       vn_out_valid,
    input  wire [     `KL_VDEG_W-1:0] vn_out_edge,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       vn_out_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    LANES*MSG_W-1:0] vn_out_msg,
    input  wire                       vn_dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       vn_dec_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [LANES*GF_M_MAX-1:0] vn_dec,

    // decision read port of kl_output, aligned words, data one cycle after enable
    input  wire                       dec_rd_en,
    input  wire [         SYM_AW-1:0] dec_rd_addr,
    output wire [LANES*GF_M_MAX-1:0] dec_rd_data
);

  `include "kl_params.vh"

  // step kinds, shared with kl_iter_ctl
  localparam [1:0] STEP_CN = 2'd0;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;

  // word index inside a column block of Z / LANES words
  localparam integer BLK_W = $clog2(`KL_Z_MAX / LANES);
  localparam integer SHIFT_HI_W = `KL_SHIFT_W - LANE_W;

  // node record ring, deep enough to cover the lane latency at degree 2
  localparam integer NODE_SLOTS = 8;
  localparam integer NODE_W = 3;
  // a node's records sit at {slot, edge}, so the ring has 2^n entries
  localparam integer REC_AW = NODE_W + `KL_DEG_W;
  localparam integer REC_ENTRIES = 1 << REC_AW;
  localparam integer REC_W = 2 * EDGE_AW + LANE_W;
  localparam integer SYM_REC_W = 2 * SYM_AW;
  localparam integer LANE_BUS_W = `KL_CH_W + GF_M_MAX;

  function [REC_AW-1:0] record_index(input [NODE_W-1:0] slot, input [`KL_DEG_W-1:0] edge_number);
    record_index = {slot, edge_number};
  endfunction

  // ---------------------------------------------------------------------
  // Step intake

  reg ready_reg;
  reg [NODE_W:0] node_issue_ptr_reg;
  reg [NODE_W:0] node_wb_ptr_reg;
  reg [NODE_W:0] dec_issue_ptr_reg;
  reg [NODE_W:0] dec_wb_ptr_reg;
  reg [NODE_W - 1:0] node_slot_reg;
  reg cn_parity_reg;
  reg vn_parity_reg;

  wire [NODE_W:0] node_count = node_issue_ptr_reg - node_wb_ptr_reg;
  wire [NODE_W:0] dec_count = dec_issue_ptr_reg - dec_wb_ptr_reg;
  wire node_full = node_count[NODE_W];
  wire dec_full = dec_count[NODE_W];
  wire step_writes = (s_step_kind != STEP_CHECK);
  wire step_is_vn = (s_step_kind == STEP_VN);
  wire step_is_layer = (s_step_kind == STEP_LAYER);

  // A new node needs a free record slot, and a variable node also a decision slot.
  wire ring_stall = s_step_node_start && step_writes && (node_full || (step_is_vn && dec_full));

  assign s_step_ready = ready_reg && !ring_stall;

  wire step_take = s_step_valid && s_step_ready;
  wire new_node = step_take && s_step_node_start && step_writes;
  wire new_dec = new_node && step_is_vn;
  wire [NODE_W-1:0] step_slot = s_step_node_start ? node_issue_ptr_reg[NODE_W-1:0] : node_slot_reg;
  // Each lane bus has its own group parity, so the bit toggles from one node
  // to the next of that bus even when a pass is cut short by an abort.
  wire step_parity = step_is_vn ? vn_parity_reg : cn_parity_reg;
  wire step_group = s_step_node_start ? !step_parity : step_parity;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg          <= 1'b0;
      node_issue_ptr_reg <= {(NODE_W + 1) {1'b0}};
      dec_issue_ptr_reg  <= {(NODE_W + 1) {1'b0}};
      node_slot_reg      <= {NODE_W{1'b0}};
      cn_parity_reg      <= 1'b0;
      vn_parity_reg      <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
      if (new_node) begin
        node_issue_ptr_reg <= node_issue_ptr_reg + 1'b1;
        node_slot_reg      <= node_issue_ptr_reg[NODE_W-1:0];
      end
      if (new_dec) dec_issue_ptr_reg <= dec_issue_ptr_reg + 1'b1;
      if (step_take && s_step_node_start) begin
        if (step_is_vn) vn_parity_reg <= !vn_parity_reg;
        else cn_parity_reg <= !cn_parity_reg;
      end
    end
  end

  // Word of the block read by the banks at or above s mod LANES, and by the
  // banks below it. Variable-node steps read the aligned word.
  wire [BLK_W:0] block_words = s_step_z[`KL_Z_W-1:LANE_W];
  wire [BLK_W - 1:0] group_word = s_step_z0[LANE_W+BLK_W-1:LANE_W];
  wire [   SHIFT_HI_W-1:0] shift_hi = step_is_vn ? {SHIFT_HI_W{1'b0}} : s_step_shift[`KL_SHIFT_W-1:LANE_W];
  wire [LANE_W-1:0] shift_lo = step_is_vn ? {LANE_W{1'b0}} : s_step_shift[LANE_W-1:0];
  wire [BLK_W:0] word_sum = {1'b0, group_word} + {{(BLK_W + 1 - SHIFT_HI_W) {1'b0}}, shift_hi};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BLK_W:0] word_wrap = word_sum - block_words;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      BLK_W - 1:0] word_low = (word_sum >= block_words) ? word_wrap[BLK_W-1:0] : word_sum[BLK_W-1:0];

  wire [BLK_W:0] word_inc = {1'b0, word_low} + 1'b1;
  wire [BLK_W - 1:0] word_high = (word_inc == block_words) ? {BLK_W{1'b0}} : word_inc[BLK_W-1:0];
  wire [      SYM_AW-1:0] column_base = {{(SYM_AW - `KL_COL_W) {1'b0}}, s_step_col} *
      {{(SYM_AW - BLK_W - 1) {1'b0}}, block_words};

  // ---------------------------------------------------------------------
  // Stage 1: block words

  reg p1_valid_reg;
  reg [1:0] p1_kind_reg;
  reg p1_first_pass_reg;
  reg p1_syn_reg;
  reg p1_half_reg;
  reg [EDGE_AW-1:0] p1_base_reg;
  reg p1_read_a_reg;
  reg p1_read_b_reg;
  reg [EDGE_AW-1:0] p1_base_a_reg;
  reg [EDGE_AW-1:0] p1_base_b_reg;
  reg [SYM_AW-1:0] p1_column_base_reg;
  reg [BLK_W-1:0] p1_word_low_reg;
  reg [BLK_W-1:0] p1_word_high_reg;
  reg [LANE_W-1:0] p1_shift_lo_reg;
  reg [GF_M_MAX-1:0] p1_label_reg;
  reg p1_node_start_reg;
  reg p1_node_end_reg;
  reg [`KL_DEG_W-1:0] p1_edge_reg;
  reg [`KL_DEG_W-1:0] p1_degree_reg;
  reg p1_group_reg;
  reg [NODE_W-1:0] p1_slot_reg;
  reg [NODE_W-1:0] p1_dec_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) p1_valid_reg <= 1'b0;
    else p1_valid_reg <= step_take;
  end

  always @(posedge clk) begin
    if (step_take) begin
      p1_kind_reg        <= s_step_kind;
      p1_first_pass_reg  <= s_step_first_pass;
      p1_syn_reg         <= s_step_syn;
      p1_half_reg        <= s_step_half;
      p1_base_reg        <= s_step_base;
      p1_read_a_reg      <= step_is_layer && s_step_read_a;
      p1_read_b_reg      <= step_is_layer && s_step_read_b;
      p1_column_base_reg <= column_base;
      p1_word_low_reg    <= word_low;
      p1_word_high_reg   <= word_high;
      p1_shift_lo_reg    <= shift_lo;
      p1_label_reg       <= s_step_label;
      p1_node_start_reg  <= s_step_node_start;
      p1_node_end_reg    <= s_step_node_end;
      p1_edge_reg        <= s_step_edge;
      p1_degree_reg      <= s_step_degree;
      p1_group_reg       <= step_group;
      p1_slot_reg        <= step_slot;
      p1_dec_slot_reg    <= dec_issue_ptr_reg[NODE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (step_take && step_is_layer) begin
      p1_base_a_reg <= s_step_base_a;
      p1_base_b_reg <= s_step_base_b;
    end
  end

  wire p1_is_layer = (p1_kind_reg == STEP_LAYER);

  // ---------------------------------------------------------------------
  // Stage 2: addresses, memory reads and node records

  reg                   p2_valid_reg;
  reg [            1:0] p2_kind_reg;
  reg                   p2_first_pass_reg;
  reg                   p2_syn_reg;
  reg                   p2_half_reg;
  reg [    EDGE_AW-1:0] p2_edge_addr_low_reg;
  reg [    EDGE_AW-1:0] p2_edge_addr_high_reg;
  reg                   p2_read_a_reg;
  reg                   p2_read_b_reg;
  reg [    EDGE_AW-1:0] p2_addr_a_low_reg;
  reg [    EDGE_AW-1:0] p2_addr_a_high_reg;
  reg [    EDGE_AW-1:0] p2_addr_b_low_reg;
  reg [    EDGE_AW-1:0] p2_addr_b_high_reg;
  reg [     SYM_AW-1:0] p2_sym_addr_low_reg;
  reg [     SYM_AW-1:0] p2_sym_addr_high_reg;
  reg [     LANE_W-1:0] p2_shift_lo_reg;
  reg [GF_M_MAX-1:0] p2_label_reg;
  reg                   p2_node_start_reg;
  reg                   p2_node_end_reg;
  reg [  `KL_DEG_W-1:0] p2_edge_reg;
  reg [  `KL_DEG_W-1:0] p2_degree_reg;
  reg                   p2_group_reg;
  reg [     NODE_W-1:0] p2_slot_reg;
  reg [     NODE_W-1:0] p2_dec_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= p1_valid_reg;
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_kind_reg           <= p1_kind_reg;
      p2_first_pass_reg     <= p1_first_pass_reg;
      p2_syn_reg            <= p1_syn_reg;
      p2_half_reg           <= p1_half_reg;
      p2_edge_addr_low_reg  <= p1_base_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_low_reg};
      p2_edge_addr_high_reg <= p1_base_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_high_reg};
      p2_read_a_reg         <= p1_read_a_reg;
      p2_read_b_reg         <= p1_read_b_reg;
      p2_sym_addr_low_reg   <= p1_column_base_reg + {{(SYM_AW - BLK_W) {1'b0}}, p1_word_low_reg};
      p2_sym_addr_high_reg  <= p1_column_base_reg + {{(SYM_AW - BLK_W) {1'b0}}, p1_word_high_reg};
      p2_shift_lo_reg       <= p1_shift_lo_reg;
      p2_label_reg          <= p1_label_reg;
      p2_node_start_reg     <= p1_node_start_reg;
      p2_node_end_reg       <= p1_node_end_reg;
      p2_edge_reg           <= p1_edge_reg;
      p2_degree_reg         <= p1_degree_reg;
      p2_group_reg          <= p1_group_reg;
      p2_slot_reg           <= p1_slot_reg;
      p2_dec_slot_reg       <= p1_dec_slot_reg;
    end
  end

  // other edges of a layered step, at the step's own words of their blocks
  always @(posedge clk) begin
    if (p1_valid_reg && p1_is_layer) begin
      p2_addr_a_low_reg  <= p1_base_a_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_low_reg};
      p2_addr_a_high_reg <= p1_base_a_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_high_reg};
      p2_addr_b_low_reg  <= p1_base_b_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_low_reg};
      p2_addr_b_high_reg <= p1_base_b_reg + {{(EDGE_AW - BLK_W) {1'b0}}, p1_word_high_reg};
    end
  end

  // memories read by this step
  wire p2_is_cn = (p2_kind_reg == STEP_CN);
  wire p2_is_vn = (p2_kind_reg == STEP_VN);
  wire p2_is_check = (p2_kind_reg == STEP_CHECK);
  wire p2_is_layer = (p2_kind_reg == STEP_LAYER);
  wire p2_layer = p2_valid_reg && p2_is_layer;
  wire p2_edge_read = p2_valid_reg && (p2_is_vn || (p2_is_cn && !p2_first_pass_reg) ||
      (p2_is_layer && p2_read_a_reg));
  wire p2_edge_b_read = p2_layer && p2_read_b_reg;
  wire p2_ch_read = p2_valid_reg && (p2_is_vn || (p2_is_cn && p2_first_pass_reg) || p2_is_layer);
  wire p2_dec_read = p2_valid_reg && (p2_is_check || (p2_is_cn && p2_syn_reg) || p2_is_layer);

  // Node records. The edge records are written almost every cycle, so they
  // sit in a gated word store.
  wire [REC_ENTRIES*REC_W-1:0] edge_record_words;
  wire [REC_W-1:0] edge_record_mem[0:REC_ENTRIES-1];
  wire [REC_ENTRIES*SYM_REC_W-1:0] sym_record_words;
  wire [SYM_REC_W-1:0] sym_record_mem[0:REC_ENTRIES-1];
  reg [`KL_DEG_W-1:0] node_degree_mem[0:NODE_SLOTS-1];
  reg [SYM_AW-1:0] dec_record_mem[0:NODE_SLOTS-1];

  wire [REC_AW-1:0] p2_record_index = record_index(p2_slot_reg, p2_edge_reg);

  kl_ram_flops #(
      .WIDTH(REC_W),
      .DEPTH(REC_ENTRIES)
  ) u_edge_records (
      .clk    (clk),
      .test_en(test_en),
      .wr_en  (p2_valid_reg && !p2_is_check),
      .wr_addr(p2_record_index),
      .wr_data({p2_edge_addr_high_reg, p2_edge_addr_low_reg, p2_shift_lo_reg}),
      .words  (edge_record_words)
  );

  // symbol addresses, kept for the decision write of a layered edge only
  kl_ram_flops #(
      .WIDTH(SYM_REC_W),
      .DEPTH(REC_ENTRIES)
  ) u_sym_records (
      .clk    (clk),
      .test_en(test_en),
      .wr_en  (p2_layer),
      .wr_addr(p2_record_index),
      .wr_data({p2_sym_addr_high_reg, p2_sym_addr_low_reg}),
      .words  (sym_record_words)
  );

  genvar record;
  generate
    for (record = 0; record < REC_ENTRIES; record = record + 1) begin : g_record
      assign edge_record_mem[record] = edge_record_words[record*REC_W+:REC_W];
      assign sym_record_mem[record]  = sym_record_words[record*SYM_REC_W+:SYM_REC_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (p2_valid_reg && !p2_is_check && p2_node_start_reg) begin
      node_degree_mem[p2_slot_reg] <= p2_degree_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg && p2_is_vn && p2_node_start_reg) begin
      dec_record_mem[p2_dec_slot_reg] <= p2_sym_addr_low_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Memories

  wire [  LANES*EDGE_AW-1:0] edge_rd_addr;
  wire [    LANES*MSG_W-1:0] edge_rd_data;
  wire [  LANES*EDGE_AW-1:0] edge_b_rd_addr;
  wire [    LANES*MSG_W-1:0] edge_b_rd_data;
  wire [  LANES*EDGE_AW-1:0] edge_wr_addr;
  wire [    LANES*MSG_W-1:0] edge_wr_data;
  wire                       edge_wr_en;
  wire                       edge_b_wr_en;
  wire [          LANES-1:0] dec_mem_rd_en;
  wire [   LANES*SYM_AW-1:0] dec_mem_rd_addr;
  wire [LANES*GF_M_MAX-1:0] dec_mem_rd_data;
  wire                       dec_mem_wr_en;
  wire [   LANES*SYM_AW-1:0] dec_mem_wr_addr;
  wire [LANES*GF_M_MAX-1:0] dec_mem_wr_data;
  wire [   LANES*SYM_AW-1:0] sym_rd_addr;

  // copy A reads edge a in a layered step and the step's own edge otherwise
  wire [EDGE_AW-1:0] read_a_low = p2_is_layer ? p2_addr_a_low_reg : p2_edge_addr_low_reg;
  wire [EDGE_AW-1:0] read_a_high = p2_is_layer ? p2_addr_a_high_reg : p2_edge_addr_high_reg;

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      localparam [LANE_W:0] BANK_ID = bank;
      wire wrapped = ({1'b0, p2_shift_lo_reg} > BANK_ID);

      assign edge_rd_addr[bank*EDGE_AW+:EDGE_AW] = wrapped ? read_a_high : read_a_low;
      assign edge_b_rd_addr[bank*EDGE_AW+:EDGE_AW] = wrapped ? p2_addr_b_high_reg : p2_addr_b_low_reg;
      assign sym_rd_addr[bank*SYM_AW+:SYM_AW] = wrapped ? p2_sym_addr_high_reg : p2_sym_addr_low_reg;
      assign dec_mem_rd_addr[bank*SYM_AW+:SYM_AW] = p2_dec_read ? sym_rd_addr[bank*SYM_AW+:SYM_AW] : dec_rd_addr;
      assign dec_mem_rd_en[bank] = p2_dec_read || dec_rd_en;

      kl_ram_1r1w #(
          .WIDTH(MSG_W),
          .DEPTH(EDGE_DEPTH)
      ) u_edge_ram (
          .clk    (clk),
          .test_en(test_en),
          .rd_en  (p2_edge_read),
          .rd_addr(edge_rd_addr[bank*EDGE_AW+:EDGE_AW]),
          .rd_data(edge_rd_data[bank*MSG_W+:MSG_W]),
          .wr_en  (edge_wr_en),
          .wr_addr(edge_wr_addr[bank*EDGE_AW+:EDGE_AW]),
          .wr_data(edge_wr_data[bank*MSG_W+:MSG_W])
      );

      // copy B, written with copy A by layered outputs only
      kl_ram_1r1w #(
          .WIDTH(MSG_W),
          .DEPTH(EDGE_DEPTH)
      ) u_edge_b_ram (
          .clk    (clk),
          .test_en(test_en),
          .rd_en  (p2_edge_b_read),
          .rd_addr(edge_b_rd_addr[bank*EDGE_AW+:EDGE_AW]),
          .rd_data(edge_b_rd_data[bank*MSG_W+:MSG_W]),
          .wr_en  (edge_b_wr_en),
          .wr_addr(edge_wr_addr[bank*EDGE_AW+:EDGE_AW]),
          .wr_data(edge_wr_data[bank*MSG_W+:MSG_W])
      );

      kl_ram_1r1w #(
          .WIDTH(GF_M_MAX),
          .DEPTH(SYM_DEPTH)
      ) u_dec_ram (
          .clk    (clk),
          .test_en(test_en),
          .rd_en  (dec_mem_rd_en[bank]),
          .rd_addr(dec_mem_rd_addr[bank*SYM_AW+:SYM_AW]),
          .rd_data(dec_mem_rd_data[bank*GF_M_MAX+:GF_M_MAX]),
          .wr_en  (dec_mem_wr_en),
          .wr_addr(dec_mem_wr_addr[bank*SYM_AW+:SYM_AW]),
          .wr_data(dec_mem_wr_data[bank*GF_M_MAX+:GF_M_MAX])
      );
    end
  endgenerate

  assign ch_rd_en = {LANES{p2_ch_read}};
  assign ch_rd_half = p2_half_reg;
  assign ch_rd_addr = sym_rd_addr;
  assign dec_rd_data = dec_mem_rd_data;

  // ---------------------------------------------------------------------
  // Stage 3: rotation into lane order

  reg                   p3_valid_reg;
  reg [            1:0] p3_kind_reg;
  reg                   p3_first_pass_reg;
  reg                   p3_syn_reg;
  reg                   p3_read_a_reg;
  reg                   p3_read_b_reg;
  reg [     LANE_W-1:0] p3_shift_lo_reg;
  reg [GF_M_MAX-1:0] p3_label_reg;
  reg                   p3_node_start_reg;
  reg                   p3_node_end_reg;
  reg [  `KL_DEG_W-1:0] p3_edge_reg;
  reg [  `KL_DEG_W-1:0] p3_degree_reg;
  reg                   p3_group_reg;

  always @(posedge clk) begin
    if (!rst_n) p3_valid_reg <= 1'b0;
    else p3_valid_reg <= p2_valid_reg;
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_kind_reg       <= p2_kind_reg;
      p3_first_pass_reg <= p2_first_pass_reg;
      p3_syn_reg        <= p2_syn_reg;
      p3_read_a_reg     <= p2_read_a_reg;
      p3_read_b_reg     <= p2_read_b_reg;
      p3_shift_lo_reg   <= p2_shift_lo_reg;
      p3_label_reg      <= p2_label_reg;
      p3_node_start_reg <= p2_node_start_reg;
      p3_node_end_reg   <= p2_node_end_reg;
      p3_edge_reg       <= p2_edge_reg;
      p3_degree_reg     <= p2_degree_reg;
      p3_group_reg      <= p2_group_reg;
    end
  end

  wire p3_is_cn = (p3_kind_reg == STEP_CN);
  wire p3_is_vn = (p3_kind_reg == STEP_VN);
  wire p3_is_layer = (p3_kind_reg == STEP_LAYER);
  wire p3_cn_lane = p3_valid_reg && !p3_is_vn && !p3_is_layer;
  wire p3_vn_lane = p3_valid_reg && p3_is_vn;
  wire p3_layer_lane = p3_valid_reg && p3_is_layer;
  wire p3_syn_en = p3_syn_reg || !p3_is_cn;

  // bank-ordered words, message or channel index beside the decision
  wire [LANES*LANE_BUS_W-1:0] bank_words;
  wire [LANES*LANE_BUS_W-1:0] lane_words;
  wire [   LANES*`KL_CH_W-1:0] lane_msg;
  wire [  LANES*GF_M_MAX-1:0] lane_dec;

  // both edge copies of a layered step, held at zero in other steps
  wire [ LANES*2*MSG_W-1:0] bank_edges;
  wire [ LANES*2*MSG_W-1:0] lane_edges;
  wire [   LANES*MSG_W-1:0] lane_edge_a;
  wire [   LANES*MSG_W-1:0] lane_edge_b;

  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_lane_word
      wire [`KL_CH_W-1:0] message = (p3_first_pass_reg || p3_is_layer) ?
          ch_rd_data[bank*`KL_CH_W+:`KL_CH_W] :
          {{(`KL_CH_W - MSG_W) {1'b0}}, edge_rd_data[bank*MSG_W+:MSG_W]};
      assign bank_words[bank*LANE_BUS_W+:LANE_BUS_W] = {
        message, dec_mem_rd_data[bank*GF_M_MAX+:GF_M_MAX]
      };
      assign lane_msg[bank*`KL_CH_W+:`KL_CH_W] = lane_words[bank*LANE_BUS_W+GF_M_MAX+:`KL_CH_W];
      assign lane_dec[bank*GF_M_MAX+:GF_M_MAX] = lane_words[bank*LANE_BUS_W+:GF_M_MAX];

      assign bank_edges[bank*2*MSG_W+:2*MSG_W] = {2 * MSG_W{p3_is_layer}} & {
        edge_b_rd_data[bank*MSG_W+:MSG_W], edge_rd_data[bank*MSG_W+:MSG_W]
      };
      assign lane_edge_a[bank*MSG_W+:MSG_W] = lane_edges[bank*2*MSG_W+:MSG_W];
      assign lane_edge_b[bank*MSG_W+:MSG_W] = lane_edges[bank*2*MSG_W+MSG_W+:MSG_W];
    end
  endgenerate

  kl_rotate #(
      .LANES(LANES),
      .W    (LANE_BUS_W)
  ) u_read_rotate (
      .in    (bank_words),
      .amount(p3_shift_lo_reg),
      .out   (lane_words)
  );

  kl_rotate #(
      .LANES(LANES),
      .W    (2 * MSG_W)
  ) u_edge_rotate (
      .in    (bank_edges),
      .amount(p3_shift_lo_reg),
      .out   (lane_edges)
  );

  // ---------------------------------------------------------------------
  // Variable-node lane inputs

  reg                       vn_valid_reg;
  reg                       vn_layered_reg;
  reg                       vn_read_a_reg;
  reg                       vn_read_b_reg;
  reg                       vn_node_start_reg;
  reg                       vn_node_end_reg;
  reg [     `KL_VDEG_W-1:0] vn_edge_reg;
  reg [     `KL_VDEG_W-1:0] vn_degree_reg;
  reg                       vn_group_reg;
  reg [    LANES*MSG_W-1:0] vn_msg_reg;
  reg [    LANES*MSG_W-1:0] vn_msg_b_reg;
  reg [ LANES*`KL_CH_W-1:0] vn_ch_reg;

  wire vn_load = p3_vn_lane || p3_layer_lane;

  always @(posedge clk) begin
    if (!rst_n) vn_valid_reg <= 1'b0;
    else vn_valid_reg <= vn_load;
  end

  // A layered edge is no node of the variable-node lanes, so its node flags are low.
  always @(posedge clk) begin
    if (vn_load) begin
      vn_layered_reg    <= p3_is_layer;
      vn_read_a_reg     <= p3_read_a_reg;
      vn_read_b_reg     <= p3_read_b_reg;
      vn_node_start_reg <= p3_node_start_reg && p3_is_vn;
      vn_node_end_reg   <= p3_node_end_reg && p3_is_vn;
      vn_msg_reg        <= p3_is_layer ? lane_edge_a : edge_rd_data;
      vn_ch_reg         <= p3_is_layer ? lane_msg : ch_rd_data;
    end
  end

  always @(posedge clk) begin
    if (p3_vn_lane) begin
      vn_edge_reg   <= p3_edge_reg[`KL_VDEG_W-1:0];
      vn_degree_reg <= p3_degree_reg[`KL_VDEG_W-1:0];
      vn_group_reg  <= p3_group_reg;
    end
  end

  always @(posedge clk) begin
    if (p3_layer_lane) vn_msg_b_reg <= lane_edge_b;
  end

  assign vn_in_valid = vn_valid_reg;
  assign vn_in_layered = vn_layered_reg;
  assign vn_in_read_a = vn_read_a_reg;
  assign vn_in_read_b = vn_read_b_reg;
  assign vn_in_node_start = vn_node_start_reg;
  assign vn_in_node_end = vn_node_end_reg;
  assign vn_in_edge = vn_edge_reg;
  assign vn_in_degree = vn_degree_reg;
  assign vn_in_group = vn_group_reg;
  assign vn_in_msg = vn_msg_reg;
  assign vn_in_msg_b = vn_msg_b_reg;
  assign vn_in_ch = vn_ch_reg;

  // ---------------------------------------------------------------------
  // Layered delay, two cycles while the variable-node lanes form v2c

  wire l1_valid = vn_valid_reg && vn_layered_reg;

  reg                      l1_first_pass_reg;
  reg                      l1_node_start_reg;
  reg                      l1_node_end_reg;
  reg [     `KL_DEG_W-1:0] l1_edge_reg;
  reg [     `KL_DEG_W-1:0] l1_degree_reg;
  reg                      l1_group_reg;
  reg [      GF_M_MAX-1:0] l1_label_reg;
  reg [LANES*GF_M_MAX-1:0] l1_dec_reg;

  always @(posedge clk) begin
    if (p3_layer_lane) begin
      l1_first_pass_reg <= p3_first_pass_reg;
      l1_node_start_reg <= p3_node_start_reg;
      l1_node_end_reg   <= p3_node_end_reg;
      l1_edge_reg       <= p3_edge_reg;
      l1_degree_reg     <= p3_degree_reg;
      l1_group_reg      <= p3_group_reg;
      l1_label_reg      <= p3_label_reg;
      l1_dec_reg        <= lane_dec;
    end
  end

  reg                      l2_valid_reg;
  reg                      l2_first_pass_reg;
  reg                      l2_node_start_reg;
  reg                      l2_node_end_reg;
  reg [     `KL_DEG_W-1:0] l2_edge_reg;
  reg [     `KL_DEG_W-1:0] l2_degree_reg;
  reg                      l2_group_reg;
  reg [      GF_M_MAX-1:0] l2_label_reg;
  reg [LANES*GF_M_MAX-1:0] l2_dec_reg;
  reg [LANES*`KL_CH_W-1:0] l2_ch_reg;

  always @(posedge clk) begin
    if (!rst_n) l2_valid_reg <= 1'b0;
    else l2_valid_reg <= l1_valid;
  end

  always @(posedge clk) begin
    if (l1_valid) begin
      l2_first_pass_reg <= l1_first_pass_reg;
      l2_node_start_reg <= l1_node_start_reg;
      l2_node_end_reg   <= l1_node_end_reg;
      l2_edge_reg       <= l1_edge_reg;
      l2_degree_reg     <= l1_degree_reg;
      l2_group_reg      <= l1_group_reg;
      l2_label_reg      <= l1_label_reg;
      l2_dec_reg        <= l1_dec_reg;
      l2_ch_reg         <= vn_ch_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Check-node lane inputs, from stage 3 or from the layered delay. A layered
  // step arrives two cycles later than a flooding one, so no other step may be
  // taken within two cycles after it. kl_iter_ctl drains the unit (mm_idle)
  // after every layer, which covers that.

  reg                       cn_valid_reg;
  reg                       cn_layered_reg;
  reg                       cn_first_pass_reg;
  reg                       cn_table_en_reg;
  reg                       cn_syn_en_reg;
  reg                       cn_node_start_reg;
  reg                       cn_node_end_reg;
  reg [      `KL_DEG_W-1:0] cn_edge_reg;
  reg [      `KL_DEG_W-1:0] cn_degree_reg;
  reg                       cn_group_reg;
  reg [    GF_M_MAX-1:0] cn_label_reg;
  reg [ LANES*`KL_CH_W-1:0] cn_msg_reg;
  reg [LANES*GF_M_MAX-1:0] cn_dec_reg;

  always @(posedge clk) begin
    if (!rst_n) cn_valid_reg <= 1'b0;
    else cn_valid_reg <= p3_cn_lane || l2_valid_reg;
  end

  always @(posedge clk) begin
    if (l2_valid_reg) begin
      cn_layered_reg    <= 1'b1;
      cn_first_pass_reg <= l2_first_pass_reg;
      cn_table_en_reg   <= 1'b1;
      cn_syn_en_reg     <= 1'b1;
      cn_node_start_reg <= l2_node_start_reg;
      cn_node_end_reg   <= l2_node_end_reg;
      cn_edge_reg       <= l2_edge_reg;
      cn_degree_reg     <= l2_degree_reg;
      cn_group_reg      <= l2_group_reg;
      cn_label_reg      <= l2_label_reg;
    end else if (p3_cn_lane) begin
      cn_layered_reg    <= 1'b0;
      cn_first_pass_reg <= p3_first_pass_reg;
      cn_table_en_reg   <= p3_is_cn;
      cn_syn_en_reg     <= p3_syn_en;
      cn_node_start_reg <= p3_node_start_reg;
      cn_node_end_reg   <= p3_node_end_reg;
      cn_edge_reg       <= p3_edge_reg;
      cn_degree_reg     <= p3_degree_reg;
      cn_group_reg      <= p3_group_reg;
      cn_label_reg      <= p3_label_reg;
    end
  end

  always @(posedge clk) begin
    if (l2_valid_reg) cn_msg_reg <= l2_ch_reg;
    else if (p3_cn_lane && p3_is_cn) cn_msg_reg <= lane_msg;
  end

  always @(posedge clk) begin
    if (l2_valid_reg) cn_dec_reg <= l2_dec_reg;
    else if (p3_cn_lane && p3_syn_en) cn_dec_reg <= lane_dec;
  end

  assign cn_in_valid = cn_valid_reg;
  assign cn_in_layered = cn_layered_reg;
  assign cn_in_first_pass = cn_first_pass_reg;
  assign cn_in_table_en = cn_table_en_reg;
  assign cn_in_syn_en = cn_syn_en_reg;
  assign cn_in_node_start = cn_node_start_reg;
  assign cn_in_node_end = cn_node_end_reg;
  assign cn_in_edge = cn_edge_reg;
  assign cn_in_degree = cn_degree_reg;
  assign cn_in_group = cn_group_reg;
  assign cn_in_label = cn_label_reg;
  assign cn_in_msg = cn_msg_reg;
  assign cn_in_dec = cn_dec_reg;

  // ---------------------------------------------------------------------
  // Write-back, stage 1: record lookup

  wire out_valid = cn_out_valid || vn_out_valid;
  wire [  `KL_DEG_W-1:0] out_edge = cn_out_valid ? cn_out_edge :
      {{(`KL_DEG_W - `KL_VDEG_W) {1'b0}}, vn_out_edge};
  wire [LANES*MSG_W-1:0] out_msg = cn_out_valid ? cn_out_msg : vn_out_msg;
  wire [NODE_W-1:0] wb_slot = node_wb_ptr_reg[NODE_W-1:0];
  wire [REC_AW-1:0] wb_record_index = record_index(wb_slot, out_edge);
  wire [`KL_DEG_W-1:0] wb_degree = node_degree_mem[wb_slot];
  wire wb_node_done = out_valid && (out_edge == wb_degree - 1'b1);
  wire dec_out = vn_dec_valid;
  wire layered_out = cn_out_valid && cn_out_layered;
  wire dec_write = dec_out || layered_out;

  reg w1_valid_reg;
  reg w1_layered_reg;
  reg [LANES*MSG_W-1:0] w1_msg_reg;
  reg [REC_W-1:0] w1_record_reg;
  reg [SYM_REC_W-1:0] w1_sym_record_reg;
  reg w1_dec_valid_reg;
  reg [LANES*GF_M_MAX-1:0] w1_dec_reg;
  reg [SYM_AW-1:0] w1_dec_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      node_wb_ptr_reg  <= {(NODE_W + 1) {1'b0}};
      dec_wb_ptr_reg   <= {(NODE_W + 1) {1'b0}};
      w1_valid_reg     <= 1'b0;
      w1_layered_reg   <= 1'b0;
      w1_dec_valid_reg <= 1'b0;
    end else begin
      if (wb_node_done) node_wb_ptr_reg <= node_wb_ptr_reg + 1'b1;
      if (dec_out) dec_wb_ptr_reg <= dec_wb_ptr_reg + 1'b1;
      w1_valid_reg     <= out_valid;
      w1_layered_reg   <= layered_out;
      w1_dec_valid_reg <= dec_write;
    end
  end

  always @(posedge clk) begin
    if (out_valid) begin
      w1_msg_reg    <= out_msg;
      w1_record_reg <= edge_record_mem[wb_record_index];
    end
  end

  always @(posedge clk) begin
    if (layered_out) w1_sym_record_reg <= sym_record_mem[wb_record_index];
  end

  always @(posedge clk) begin
    if (dec_write) w1_dec_reg <= layered_out ? cn_out_dec : vn_dec;
  end

  always @(posedge clk) begin
    if (dec_out) w1_dec_addr_reg <= dec_record_mem[dec_wb_ptr_reg[NODE_W-1:0]];
  end

  // ---------------------------------------------------------------------
  // Write-back, stage 2: inverse rotation into bank order

  wire [EDGE_AW-1:0] w1_addr_high = w1_record_reg[LANE_W+EDGE_AW+:EDGE_AW];
  wire [EDGE_AW-1:0] w1_addr_low = w1_record_reg[LANE_W+:EDGE_AW];
  wire [ LANE_W-1:0] w1_shift_lo = w1_record_reg[LANE_W-1:0];
  wire [ LANE_W-1:0] w1_unrotate = {LANE_W{1'b0}} - w1_shift_lo;
  wire [ SYM_AW-1:0] w1_sym_high = w1_sym_record_reg[SYM_AW+:SYM_AW];
  wire [ SYM_AW-1:0] w1_sym_low = w1_sym_record_reg[SYM_AW-1:0];
  // a variable-node decision is already aligned
  wire [ LANE_W-1:0] w1_dec_unrotate = w1_layered_reg ? w1_unrotate : {LANE_W{1'b0}};

  kl_rotate #(
      .LANES(LANES),
      .W    (MSG_W)
  ) u_write_rotate (
      .in    (w1_msg_reg),
      .amount(w1_unrotate),
      .out   (edge_wr_data)
  );

  kl_rotate #(
      .LANES(LANES),
      .W    (GF_M_MAX)
  ) u_dec_write_rotate (
      .in    (w1_dec_reg),
      .amount(w1_dec_unrotate),
      .out   (dec_mem_wr_data)
  );

  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_write_addr
      localparam [LANE_W:0] BANK_ID = bank;
      wire wrapped = ({1'b0, w1_shift_lo} > BANK_ID);

      assign edge_wr_addr[bank*EDGE_AW+:EDGE_AW] = wrapped ? w1_addr_high : w1_addr_low;
      assign dec_mem_wr_addr[bank*SYM_AW+:SYM_AW] = !w1_layered_reg ? w1_dec_addr_reg :
          wrapped ? w1_sym_high : w1_sym_low;
    end
  endgenerate

  assign edge_wr_en = w1_valid_reg;
  assign edge_b_wr_en = w1_valid_reg && w1_layered_reg;
  assign dec_mem_wr_en = w1_dec_valid_reg;

  // ---------------------------------------------------------------------
  // Idle once every step has reached the lanes and every write is done

  assign mm_idle = !p1_valid_reg && !p2_valid_reg && !p3_valid_reg && !cn_valid_reg &&
      !vn_valid_reg && !l2_valid_reg && (node_count == {(NODE_W + 1) {1'b0}}) &&
      (dec_count == {(NODE_W + 1) {1'b0}}) && !w1_valid_reg && !w1_dec_valid_reg;

endmodule
