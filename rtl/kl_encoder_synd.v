`include "kl_defs.vh"

// Partial syndromes of the information part
//
// The sequencer walks the row-order list one circulant a cycle. For each row
// it repeats the row's circulants once for every group of LANES checks, so
// the sum of a group is built in one accumulator and stored once, with no
// read-modify-write. An information circulant reads LANES symbols from the
// codeword buffer through the caller's wrap-and-rotate port and multiplies
// them by its label. Parity circulants take a cycle too, and leave their
// labels for the parity solve.
module kl_encoder_synd #(
    parameter integer LANES = 16,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    input wire                               clear,
    input wire                               start,
    input wire [             `KL_GF_M_W-1:0] field_m,
    input wire [                `KL_Z_W-1:0] z,
    input wire [$clog2(`KL_Z_MAX / LANES):0] zw_count,
    input wire [               `KL_NB_W-1:0] info_cols,
    input wire [             `KL_CIRC_W-1:0] ncirc,

    // row-order list
    output wire [ `KL_CIRC_W-1:0] list_index,
    input  wire [  `KL_ROW_W-1:0] entry_row,
    input  wire [  `KL_COL_W-1:0] entry_col,
    input  wire [`KL_SHIFT_W-1:0] entry_shift,
    input  wire [   GF_M_MAX-1:0] entry_label,
    input  wire                   entry_last,

    // codeword buffer read, data one cycle later in lane order
    output wire                      rd_valid,
    output wire [     `KL_COL_W-1:0] rd_col,
    output wire [   `KL_SHIFT_W-1:0] rd_offset,
    input  wire [LANES*GF_M_MAX-1:0] rotated,

    // partial syndromes to the parity solve
    input  wire                                           ps_rd_en,
    input  wire [`KL_ROW_W+$clog2(`KL_Z_MAX / LANES)-1:0] ps_rd_addr,
    output wire [                     LANES*GF_M_MAX-1:0] ps_rd_data,
    output wire [                `KL_MB_MAX*GF_M_MAX-1:0] diag_labels,
    output wire [                `KL_MB_MAX*GF_M_MAX-1:0] lower_labels,

    output wire busy
);

  `include "kl_gf.vh"

  localparam integer SYM_W = GF_M_MAX;
  localparam integer GROUP_BITS = LANES * SYM_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer ZW_AW = $clog2(`KL_Z_MAX / LANES);
  localparam integer PS_AW = `KL_ROW_W + ZW_AW;
  localparam integer PS_DEPTH = 1 << PS_AW;

  // every lane of v times h
  function [GROUP_BITS-1:0] gf_scale(input [`KL_GF_M_W-1:0] m, input [SYM_W-1:0] h,
                                     input [GROUP_BITS-1:0] v);
    integer lane;
    begin
      gf_scale = {GROUP_BITS{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        gf_scale[lane*SYM_W+:SYM_W] = kl_gf_mul(m, h, v[lane*SYM_W+:SYM_W]);
      end
    end
  endfunction

  reg synd_go_reg;
  reg [`KL_CIRC_W-1:0] synd_index_reg;
  reg [`KL_CIRC_W-1:0] synd_run_reg;
  reg [ZW_AW-1:0] synd_word_reg;

  wire synd_word_last = ({1'b0, synd_word_reg} == zw_count - 1'b1);
  wire synd_index_last = (synd_index_reg == ncirc - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      synd_go_reg <= 1'b0;
    end else if (start) begin
      synd_go_reg <= 1'b1;
    end else if (synd_go_reg && entry_last && synd_word_last && synd_index_last) begin
      synd_go_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      synd_index_reg <= {`KL_CIRC_W{1'b0}};
      synd_run_reg   <= {`KL_CIRC_W{1'b0}};
      synd_word_reg  <= {ZW_AW{1'b0}};
    end else if (synd_go_reg) begin
      if (!entry_last) begin
        synd_index_reg <= synd_index_reg + 1'b1;
      end else if (!synd_word_last) begin
        synd_index_reg <= synd_run_reg;
        synd_word_reg  <= synd_word_reg + 1'b1;
      end else begin
        synd_index_reg <= synd_index_reg + 1'b1;
        synd_run_reg   <= synd_index_reg + 1'b1;
        synd_word_reg  <= {ZW_AW{1'b0}};
      end
    end
  end

  // stage 1: list entry
  reg s1_valid_reg;
  reg [`KL_ROW_W-1:0] s1_row_reg;
  reg [`KL_COL_W-1:0] s1_col_reg;
  reg [`KL_SHIFT_W-1:0] s1_shift_reg;
  reg [GF_M_MAX-1:0] s1_label_reg;
  reg s1_last_reg;
  reg [ZW_AW-1:0] s1_word_reg;

  // stage 2: buffer read
  reg s2_valid_reg;
  reg s2_info_reg;
  reg [`KL_ROW_W-1:0] s2_row_reg;
  reg [`KL_COL_W-1:0] s2_col_reg;
  reg [`KL_SHIFT_W-1:0] s2_offset_reg;
  reg [GF_M_MAX-1:0] s2_label_reg;
  reg s2_last_reg;
  reg [ZW_AW-1:0] s2_word_reg;

  // stage 3: label multiply
  reg s3_valid_reg;
  reg [`KL_ROW_W-1:0] s3_row_reg;
  reg [GF_M_MAX-1:0] s3_label_reg;
  reg s3_last_reg;
  reg [ZW_AW-1:0] s3_word_reg;

  // stage 4: accumulate and store
  reg s4_valid_reg;
  reg [`KL_ROW_W-1:0] s4_row_reg;
  reg s4_last_reg;
  reg [ZW_AW-1:0] s4_word_reg;
  reg [GROUP_BITS-1:0] s4_product_reg;
  reg [GROUP_BITS-1:0] ps_acc_reg;

  reg [GF_M_MAX-1:0] diag_label_reg[0:`KL_MB_MAX-1];
  reg [GF_M_MAX-1:0] lower_label_reg[0:`KL_MB_MAX-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= synd_go_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (synd_go_reg) begin
      s1_row_reg   <= entry_row;
      s1_col_reg   <= entry_col;
      s1_shift_reg <= entry_shift;
      s1_label_reg <= entry_label;
      s1_last_reg  <= entry_last;
      s1_word_reg  <= synd_word_reg;
    end
  end

  // first symbol (z0 + s) mod Z of the circulant's column for checks z0 on
  wire [`KL_Z_W-1:0] s1_start = {1'b0, s1_word_reg, {LANE_W{1'b0}}} + {1'b0, s1_shift_reg};
  wire [`KL_SHIFT_W-1:0] s1_offset = (s1_start >= z) ?
      s1_start[`KL_SHIFT_W-1:0] - z[`KL_SHIFT_W-1:0] : s1_start[`KL_SHIFT_W-1:0];
  wire s1_info = ({1'b0, s1_col_reg} < info_cols);
  wire [`KL_NB_W-1:0] s1_parity = {1'b0, s1_col_reg} - info_cols;

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_info_reg <= s1_info;
      s2_row_reg <= s1_row_reg;
      s2_col_reg <= s1_col_reg;
      s2_offset_reg <= s1_offset;
      s2_label_reg <= s1_info ? s1_label_reg : {GF_M_MAX{1'b0}};
      s2_last_reg <= s1_last_reg;
      s2_word_reg <= s1_word_reg;
    end
  end

  // parity labels: d_j in row j, l_j in row j + 1
  always @(posedge clk) begin
    if (s1_valid_reg && !s1_info) begin
      if ({{(`KL_NB_W - `KL_ROW_W) {1'b0}}, s1_row_reg} == s1_parity) begin
        diag_label_reg[s1_parity[`KL_ROW_W-1:0]] <= s1_label_reg;
      end else begin
        lower_label_reg[s1_parity[`KL_ROW_W-1:0]] <= s1_label_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_row_reg   <= s2_row_reg;
      s3_label_reg <= s2_label_reg;
      s3_last_reg  <= s2_last_reg;
      s3_word_reg  <= s2_word_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_row_reg <= s3_row_reg;
      s4_last_reg <= s3_last_reg;
      s4_word_reg <= s3_word_reg;
      s4_product_reg <= gf_scale(field_m, s3_label_reg, rotated);
    end
  end

  wire [GROUP_BITS-1:0] ps_sum = ps_acc_reg ^ s4_product_reg;
  wire ps_write = s4_valid_reg && s4_last_reg;

  always @(posedge clk) begin
    if (clear) ps_acc_reg <= {GROUP_BITS{1'b0}};
    else if (s4_valid_reg) ps_acc_reg <= s4_last_reg ? {GROUP_BITS{1'b0}} : ps_sum;
  end


  // partial syndrome store, LANES checks of one row a word

  kl_ram_1r1w #(
      .WIDTH(GROUP_BITS),
      .DEPTH(PS_DEPTH)
  ) u_partial (
      .clk    (clk),
      .test_en(test_en),
      .rd_en  (ps_rd_en),
      .rd_addr(ps_rd_addr),
      .rd_data(ps_rd_data),
      .wr_en  (ps_write),
      .wr_addr({s4_row_reg, s4_word_reg}),
      .wr_data(ps_sum)
  );

  genvar row;
  generate
    for (row = 0; row < `KL_MB_MAX; row = row + 1) begin : g_label
      assign diag_labels[row*GF_M_MAX+:GF_M_MAX]  = diag_label_reg[row];
      assign lower_labels[row*GF_M_MAX+:GF_M_MAX] = lower_label_reg[row];
    end
  endgenerate

  assign list_index = synd_index_reg;
  assign rd_valid = s2_valid_reg && s2_info_reg;
  assign rd_col = s2_col_reg;
  assign rd_offset = s2_offset_reg;
  assign busy = synd_go_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg;

endmodule
