`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// Information stream to symbol groups
//
// Beats of the packed information stream are collected in a bit accumulator
// and cut into groups of LANES symbols, m bits each, in symbol order. Groups
// past the last information symbol are padded with zeros, so the shortened
// symbols come out as zero groups that need no beat.
module kl_encoder_unpack #(
    parameter integer LANES = 16,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                     start,
    input wire                     active,
    input wire [   `KL_GF_M_W-1:0] gf_m,
    input wire [`KL_SYM_IDX_W-1:0] info_symbols,
    input wire                     drain,

    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [`KL_AXI_DW-1:0] s_data,

    output wire                      group_valid,
    output wire [LANES*GF_M_MAX-1:0] group_data
);

  localparam integer SYM_W = GF_M_MAX;
  localparam integer GROUP_BITS = LANES * SYM_W;
  localparam integer ACC_W = `KL_AXI_DW + GROUP_BITS;
  localparam integer FILL_W = $clog2(ACC_W + 1);
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam [LANE_CNT_W-1:0] ALL_LANES = LANES[LANE_CNT_W-1:0];
  localparam [FILL_W-1:0] ACCEPT_LIMIT = GROUP_BITS[FILL_W-1:0];
  localparam [FILL_W-1:0] BEAT_BITS = `KL_AXI_DW;

  // GF(32) and GF(64) symbol widths, held at GF_M_MAX on a build without
  // those fields, so that the selects of their dead arms stay in range
  localparam integer SYM_W_5 = (SYM_W < 5) ? SYM_W : 5;
  localparam integer SYM_W_6 = (SYM_W < 6) ? SYM_W : 6;

  reg [ACC_W-1:0] acc_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [`KL_SYM_IDX_W-1:0] remaining_reg;
  reg [LANE_CNT_W-1:0] group_symbols_reg;
  reg [FILL_W-1:0] need_reg;
  reg [FILL_W-1:0] fill_emitted_reg;
  reg group_ready_reg;

  // symbols and bits of the next group, set up one group ahead
  wire [`KL_SYM_IDX_W-1:0] group_symbols_wide = {
    {(`KL_SYM_IDX_W - LANE_CNT_W) {1'b0}}, group_symbols_reg
  };
  wire [`KL_SYM_IDX_W-1:0] remaining_next = start ? info_symbols :
      remaining_reg - group_symbols_wide;
  wire [LANE_CNT_W-1:0] symbols_next = (remaining_next >= {
    {(`KL_SYM_IDX_W - LANE_CNT_W) {1'b0}}, ALL_LANES
  }) ? ALL_LANES : remaining_next[LANE_CNT_W-1:0];
  wire [FILL_W-1:0] symbols_wide = {{(FILL_W - LANE_CNT_W) {1'b0}}, symbols_next};
  wire [FILL_W-1:0] need_next;
  // Both outcomes of a cycle, with and without a group leaving, are formed
  // from registers and only then selected by emit. Whether the accumulator
  // holds a whole group is decided a cycle ahead, so the compare stays out
  // of the select's wide fan-out.
  wire emit = active && !drain && group_ready_reg;
  wire [FILL_W-1:0] fill_emitted = fill_emitted_reg;
  wire [ACC_W-1:0] acc_emitted = acc_reg >> need_reg;
  wire [ACC_W-1:0] beat_wide = {{GROUP_BITS{1'b0}}, s_data};
  wire [ACC_W-1:0] beat_kept = beat_wide << fill_reg;
  wire [ACC_W-1:0] beat_emitted = beat_wide << fill_emitted;
  wire [FILL_W-1:0] fill_left = emit ? fill_emitted : fill_reg;
  wire take = s_valid && s_ready && !drain;

  assign s_ready = drain || (active && (emit ? (fill_emitted <= ACCEPT_LIMIT) :
                                               (fill_reg <= ACCEPT_LIMIT)));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      fill_reg <= {FILL_W{1'b0}};
      acc_reg  <= {ACC_W{1'b0}};
    end else if (emit || take) begin
      fill_reg <= fill_left + (take ? BEAT_BITS : {FILL_W{1'b0}});
      acc_reg  <= (emit ? acc_emitted : acc_reg) | (!take ? {ACC_W{1'b0}} :
          emit ? beat_emitted : beat_kept);
    end
  end

  always @(posedge clk) begin
    if (start || emit) begin
      remaining_reg <= remaining_next;
      group_symbols_reg <= symbols_next;
      need_reg <= need_next;
    end
  end

  // The fill left after a group leaves, fill_reg - need_reg, is kept in a
  // register of its own, so that the beat shift after an emit takes its
  // amount straight from a flop. group_ready_reg holds fill_reg >= need_reg
  // of the next cycle.
  wire [FILL_W-1:0] fill_next = (!rst_n || start) ? {FILL_W{1'b0}} :
      (emit || take) ? fill_left + (take ? BEAT_BITS : {FILL_W{1'b0}}) : fill_reg;
  wire [FILL_W-1:0] need_after = (start || emit) ? need_next : need_reg;

  always @(posedge clk) begin
    fill_emitted_reg <= fill_next - need_after;
    group_ready_reg  <= (fill_next >= need_after);
  end

  // bits of a group, m a symbol
  assign need_next = `KL_SYM_BITS(gf_m, symbols_wide);

  // lane i takes bits i m to i m + m - 1, lanes past the last symbol are zero
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_CNT_W-1:0] LANE_ID = lane;
      wire used = (LANE_ID < group_symbols_reg);
      wire [SYM_W-1:0] symbol_2 = {{(SYM_W - 2) {1'b0}}, acc_reg[2*lane+:2]};
      wire [SYM_W-1:0] symbol_3 = {{(SYM_W - 3) {1'b0}}, acc_reg[3*lane+:3]};
      wire [SYM_W-1:0] symbol_4 = {{(SYM_W - 4) {1'b0}}, acc_reg[4*lane+:4]};
      wire [SYM_W-1:0] symbol_5 = {{(SYM_W - SYM_W_5) {1'b0}}, acc_reg[SYM_W_5*lane+:SYM_W_5]};
      wire [SYM_W-1:0] symbol_6 = {{(SYM_W - SYM_W_6) {1'b0}}, acc_reg[SYM_W_6*lane+:SYM_W_6]};
      assign group_data[lane*SYM_W+:SYM_W] = !used ? {SYM_W{1'b0}} :
          (gf_m == 3'd2) ? symbol_2 : (gf_m == 3'd3) ? symbol_3 :
          (GF_M_MAX >= 5 && gf_m == 3'd5) ? symbol_5 :
          (GF_M_MAX >= 6 && gf_m == 3'd6) ? symbol_6 : symbol_4;
    end
  endgenerate

  assign group_valid = emit;

endmodule
