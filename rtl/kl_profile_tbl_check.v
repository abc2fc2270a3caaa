`include "kl_defs.vh"

// List rules of a profile image, checked one entry a cycle
//
// After the header has been stored, three passes run over the 48 list
// positions of the slot being loaded. The row pass checks row contiguity,
// repeated (row, column) pairs and the parity columns, and counts the degrees.
// The column pass checks that the column-order list is a permutation with
// contiguous columns and writes the column-order entries, and a window of five
// entries trailing it gives every row-order entry the other circulants of its
// column. The degree pass writes every entry's degree while the parity label
// products are formed, and a last step checks the degree ranges and the label
// ratio.
module kl_profile_tbl_check #(
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                  clear,
    input wire                  start,
    input wire                  skip,
    input wire [`KL_GF_M_W-1:0] image_m,
    input wire [           7:0] image_mb,
    input wire [           7:0] image_nb,
    input wire [           7:0] image_c,
    input wire [   `KL_COL_W:0] info_cols,

    // column-order list bytes
    output wire [`KL_CIRC_W-1:0] order_index,
    input  wire [           7:0] order_entry,

    // list reads
    output wire [      `KL_CIRC_W-1:0] row_index,
    input  wire [`KL_RE_FIRST_BIT-1:0] row_fields,
    output wire [      `KL_CIRC_W-1:0] circ_index,
    input  wire [`KL_RE_FIRST_BIT-1:0] circ_fields,
    output wire [      `KL_CIRC_W-1:0] col_index,
    input  wire [       `KL_COL_W-1:0] col_column,

    // list writes
    output wire                                          row_flags_we,
    output wire [                        `KL_CIRC_W-1:0] row_flags_index,
    output wire                                          row_first,
    output wire                                          row_last,
    output wire                                          col_we,
    output wire [                        `KL_CIRC_W-1:0] col_write_index,
    output wire [        `KL_COL_ENTRY_W-`KL_VDEG_W-3:0] col_data,
    output wire                                          col_first,
    output wire                                          col_last,
    output wire                                          degree_we,
    output wire [                        `KL_CIRC_W-1:0] degree_index,
    output wire [                         `KL_DEG_W-1:0] row_degree,
    output wire [                        `KL_VDEG_W-1:0] col_degree,
    output wire                                          link_we,
    output wire [                        `KL_CIRC_W-1:0] link_index,
    output wire [`KL_ROW_ENTRY_W-`KL_RE_OTHER_A_LSB-1:0] link_data,

    output wire bad,
    output wire done
);

  `include "kl_gf.vh"

  localparam integer CIRC = `KL_CIRC_MAX;
  localparam integer ROW_FIELD_W = `KL_RE_FIRST_BIT;
  localparam integer LINK_W = `KL_ROW_ENTRY_W - `KL_RE_OTHER_A_LSB;
  localparam integer CIRC_LAST_I = CIRC - 1;
  localparam [`KL_CIRC_W-1:0] CIRC_LAST = CIRC_LAST_I[`KL_CIRC_W-1:0];

  localparam [2:0] CK_IDLE = 3'd0;
  localparam [2:0] CK_ROW = 3'd1;
  localparam [2:0] CK_COL = 3'd2;
  localparam [2:0] CK_DEG = 3'd3;
  localparam [2:0] CK_FINAL = 3'd4;
  localparam [2:0] CK_DONE = 3'd5;

  reg [2:0] check_state_reg;
  reg [`KL_CIRC_W-1:0] check_index_reg;

  reg row_valid_reg;
  reg [`KL_CIRC_W-1:0] row_index_reg;
  reg [ROW_FIELD_W-1:0] row_field_reg;
  reg [`KL_ROW_W-1:0] prev_row_reg;
  reg [`KL_MB_MAX-1:0] row_seen_reg;
  reg [`KL_MB_MAX*`KL_NB_MAX-1:0] pair_seen_reg;
  reg [5:0] row_count_reg[0:`KL_MB_MAX-1];
  reg [5:0] col_count_reg[0:`KL_NB_MAX-1];
  reg [GF_M_MAX-1:0] diag_label_reg[0:`KL_MB_MAX-1];
  reg [GF_M_MAX-1:0] lower_label_reg[0:`KL_MB_MAX-1];

  reg order_valid_reg;
  reg [`KL_CIRC_W-1:0] order_index_reg;
  reg [7:0] order_entry_reg;
  reg [CIRC-1:0] circ_seen_reg;
  reg col_valid_reg;
  reg [`KL_CIRC_W-1:0] col_index_reg;
  reg [`KL_CIRC_W-1:0] col_circ_reg;
  reg [ROW_FIELD_W-1:0] col_field_reg;
  reg [`KL_COL_W-1:0] prev_col_reg;
  reg [`KL_NB_MAX-1:0] col_seen_reg;

  reg degree_valid_reg;
  reg [`KL_CIRC_W-1:0] degree_index_reg;
  reg [`KL_ROW_W-1:0] degree_row_reg;
  reg [`KL_COL_W-1:0] degree_col_reg;
  reg [GF_M_MAX-1:0] lower_product_reg;
  reg [GF_M_MAX-1:0] diag_product_reg;

  wire [`KL_CIRC_W-1:0] image_c_last = image_c[`KL_CIRC_W-1:0] - 1'b1;
  wire check_used = {2'b00, check_index_reg} < image_c;
  wire check_pass_end = (check_index_reg == CIRC_LAST);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      check_state_reg <= CK_IDLE;
      check_index_reg <= {`KL_CIRC_W{1'b0}};
    end else begin
      case (check_state_reg)
        CK_IDLE:  if (start) check_state_reg <= skip ? CK_DONE : CK_ROW;
        CK_ROW, CK_COL, CK_DEG: begin
          check_index_reg <= check_pass_end ? {`KL_CIRC_W{1'b0}} : check_index_reg + 1'b1;
          if (check_pass_end) check_state_reg <= check_state_reg + 1'b1;
        end
        CK_FINAL: check_state_reg <= CK_DONE;
        default:  check_state_reg <= check_state_reg;
      endcase
    end
  end

  // row pass: contiguity, duplicates, degrees, parity columns
  wire [`KL_ROW_W-1:0] pass_row = row_field_reg[`KL_RE_ROW_LSB+:`KL_ROW_W];
  wire [`KL_COL_W-1:0] pass_col = row_field_reg[`KL_RE_COL_LSB+:`KL_COL_W];
  wire [`KL_SHIFT_W-1:0] pass_shift = row_field_reg[`KL_RE_SHIFT_LSB+:`KL_SHIFT_W];
  wire [GF_M_MAX-1:0] pass_label = row_field_reg[`KL_RE_LABEL_LSB+:GF_M_MAX];
  assign row_first = (row_index_reg == {`KL_CIRC_W{1'b0}}) || (pass_row != prev_row_reg);
  wire row_split = row_first && (row_index_reg != {`KL_CIRC_W{1'b0}}) && row_seen_reg[pass_row];
  wire row_pair_dup = pair_seen_reg[{pass_row, pass_col}];
  wire parity_col = {1'b0, pass_col} >= info_cols;
  wire [`KL_COL_W:0] parity_index = {1'b0, pass_col} - info_cols;
  wire [`KL_COL_W:0] parity_next = (parity_index == {1'b0, image_mb[`KL_COL_W-1:0]} - 1'b1) ?
      {(`KL_COL_W + 1) {1'b0}} : parity_index + 1'b1;
  wire parity_diag = ({2'b00, pass_row} == parity_index);
  wire parity_lower = ({2'b00, pass_row} == parity_next);
  wire row_bad = row_valid_reg && (row_split || row_pair_dup
      || (parity_col && ((pass_shift != {`KL_SHIFT_W{1'b0}}) || !(parity_diag || parity_lower))));

  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 1'b0;
    end else begin
      row_valid_reg <= (check_state_reg == CK_ROW) && check_used;
    end
  end

  always @(posedge clk) begin
    if (check_state_reg == CK_ROW) begin
      row_index_reg <= check_index_reg;
      row_field_reg <= row_fields;
    end
  end

  integer count_index;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      row_seen_reg  <= {`KL_MB_MAX{1'b0}};
      pair_seen_reg <= {`KL_MB_MAX * `KL_NB_MAX{1'b0}};
      for (count_index = 0; count_index < `KL_MB_MAX; count_index = count_index + 1) begin
        row_count_reg[count_index] <= 6'd0;
      end
      for (count_index = 0; count_index < `KL_NB_MAX; count_index = count_index + 1) begin
        col_count_reg[count_index] <= 6'd0;
      end
    end else if (row_valid_reg) begin
      prev_row_reg <= pass_row;
      row_seen_reg[pass_row] <= 1'b1;
      pair_seen_reg[{pass_row, pass_col}] <= 1'b1;
      row_count_reg[pass_row] <= row_count_reg[pass_row] + 1'b1;
      col_count_reg[pass_col] <= col_count_reg[pass_col] + 1'b1;
      if (parity_col && parity_diag) diag_label_reg[parity_index[`KL_ROW_W-1:0]] <= pass_label;
      if (parity_col && parity_lower) lower_label_reg[parity_index[`KL_ROW_W-1:0]] <= pass_label;
    end
  end

  // column pass: permutation, column contiguity, column-order fields
  wire order_bad_index = order_entry_reg >= image_c;
  wire [`KL_CIRC_W-1:0] order_circ = order_bad_index ? {`KL_CIRC_W{1'b0}} :
      order_entry_reg[`KL_CIRC_W-1:0];
  wire [CIRC-1:0] order_onehot = {{(CIRC - 1) {1'b0}}, 1'b1} << order_circ;
  wire order_bad = order_valid_reg && (order_bad_index || |(circ_seen_reg & order_onehot));
  wire [`KL_COL_W-1:0] order_col = col_field_reg[`KL_RE_COL_LSB+:`KL_COL_W];
  assign col_first = (col_index_reg == {`KL_CIRC_W{1'b0}}) || (order_col != prev_col_reg);
  wire col_bad = col_valid_reg && col_first && (col_index_reg != {`KL_CIRC_W{1'b0}})
      && col_seen_reg[order_col];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid_reg <= 1'b0;
      col_valid_reg   <= 1'b0;
    end else begin
      order_valid_reg <= (check_state_reg == CK_COL) && check_used;
      col_valid_reg   <= order_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (check_state_reg == CK_COL) begin
      order_index_reg <= check_index_reg;
      order_entry_reg <= order_entry;
    end
  end

  always @(posedge clk) begin
    if (order_valid_reg) begin
      col_index_reg <= order_index_reg;
      col_circ_reg  <= order_circ;
      col_field_reg <= circ_fields;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      circ_seen_reg <= {CIRC{1'b0}};
      col_seen_reg  <= {`KL_NB_MAX{1'b0}};
    end else begin
      if (order_valid_reg) circ_seen_reg <= circ_seen_reg | order_onehot;
      if (col_valid_reg) begin
        prev_col_reg <= order_col;
        col_seen_reg[order_col] <= 1'b1;
      end
    end
  end

  // Column links. Entry q of the column-order list is linked two cycles after
  // the column pass stored it, while the window holds entries q - 2 to q + 2.
  // The circulants of a column are contiguous there, so the entry's place in
  // its column and the column degree pick its other circulants a and b.
  reg back1_valid_reg;
  reg [`KL_CIRC_W-1:0] back1_circ_reg;
  reg [1:0] back1_place_reg;
  reg back1_deg3_reg;
  reg back2_valid_reg;
  reg [`KL_CIRC_W-1:0] back2_circ_reg;
  reg [1:0] back2_place_reg;
  reg back2_deg3_reg;
  reg [`KL_CIRC_W-1:0] back3_circ_reg;
  reg [`KL_CIRC_W-1:0] back4_circ_reg;
  reg link_we_reg;
  reg [`KL_CIRC_W-1:0] link_index_reg;
  reg [LINK_W-1:0] link_data_reg;

  wire [1:0] col_place = col_first ? 2'd0 : back1_place_reg + 2'd1;
  wire col_deg3 = (col_count_reg[order_col] == 6'd3);
  wire link_shift = col_valid_reg || back1_valid_reg || back2_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      back1_valid_reg <= 1'b0;
      back2_valid_reg <= 1'b0;
    end else if (link_shift) begin
      back1_valid_reg <= col_valid_reg;
      back2_valid_reg <= back1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (link_shift) begin
      back1_circ_reg  <= col_circ_reg;
      back1_place_reg <= col_place;
      back1_deg3_reg  <= col_deg3;
      back2_circ_reg  <= back1_circ_reg;
      back2_place_reg <= back1_place_reg;
      back2_deg3_reg  <= back1_deg3_reg;
      back3_circ_reg  <= back2_circ_reg;
      back4_circ_reg  <= back3_circ_reg;
    end
  end

  // others of the entry two back
  reg [`KL_CIRC_W-1:0] link_other_a;
  reg [`KL_CIRC_W-1:0] link_other_b;
  always @(*) begin
    case (back2_place_reg)
      2'd0: begin
        link_other_a = back1_circ_reg;
        link_other_b = col_circ_reg;
      end
      2'd1: begin
        link_other_a = back3_circ_reg;
        link_other_b = back1_circ_reg;
      end
      default: begin
        link_other_a = back4_circ_reg;
        link_other_b = back3_circ_reg;
      end
    endcase
    if (!back2_deg3_reg) link_other_b = {`KL_CIRC_W{1'b0}};
  end

  wire link_avail_a = (link_other_a < back2_circ_reg);
  wire link_avail_b = back2_deg3_reg && (link_other_b < back2_circ_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) link_we_reg <= 1'b0;
    else link_we_reg <= back2_valid_reg;
  end

  always @(posedge clk) begin
    if (back2_valid_reg) begin
      link_index_reg <= back2_circ_reg;
      link_data_reg  <= {back2_deg3_reg, link_avail_b, link_avail_a, link_other_b, link_other_a};
    end
  end

  // degree pass, with the label products of the parity cycle alongside
  wire label_step = (check_state_reg == CK_DEG) && ({2'b00, check_index_reg} < image_mb);

  always @(posedge clk) begin
    if (!rst_n) begin
      degree_valid_reg <= 1'b0;
    end else begin
      degree_valid_reg <= (check_state_reg == CK_DEG) && check_used;
    end
  end

  always @(posedge clk) begin
    if (check_state_reg == CK_DEG) begin
      degree_index_reg <= check_index_reg;
      degree_row_reg   <= row_fields[`KL_RE_ROW_LSB+:`KL_ROW_W];
      degree_col_reg   <= col_column;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      lower_product_reg <= {{(GF_M_MAX - 1) {1'b0}}, 1'b1};
      diag_product_reg  <= {{(GF_M_MAX - 1) {1'b0}}, 1'b1};
    end else if (label_step) begin
      lower_product_reg <= kl_gf_mul(
          image_m, lower_product_reg, lower_label_reg[check_index_reg[`KL_ROW_W-1:0]]
      );
      diag_product_reg <= kl_gf_mul(
          image_m, diag_product_reg, diag_label_reg[check_index_reg[`KL_ROW_W-1:0]]
      );
    end
  end

  // degree rules and the label ratio
  reg degree_bad;
  integer rule_index;
  always @(*) begin
    degree_bad = (lower_product_reg == diag_product_reg);
    for (rule_index = 0; rule_index < `KL_MB_MAX; rule_index = rule_index + 1) begin
      if (rule_index[7:0] < image_mb && (row_count_reg[rule_index] < 6'd4
          || row_count_reg[rule_index] > 6'd12)) begin
        degree_bad = 1'b1;
      end
    end
    for (rule_index = 0; rule_index < `KL_NB_MAX; rule_index = rule_index + 1) begin
      if (rule_index[`KL_COL_W:0] < info_cols) begin
        if (col_count_reg[rule_index] != 6'd2 && col_count_reg[rule_index] != 6'd3) begin
          degree_bad = 1'b1;
        end
      end else if (rule_index[7:0] < image_nb) begin
        if (col_count_reg[rule_index] != 6'd2) degree_bad = 1'b1;
      end
    end
  end

  assign bad = row_bad || order_bad || col_bad || ((check_state_reg == CK_FINAL) && degree_bad);
  assign done = (check_state_reg == CK_DONE);

  assign order_index = check_index_reg;
  assign row_index = check_index_reg;
  assign circ_index = order_circ;
  assign col_index = check_index_reg;

  assign row_flags_we = row_valid_reg;
  assign row_flags_index = row_index_reg;
  assign row_last = (row_index_reg == image_c_last);
  assign col_we = col_valid_reg;
  assign col_write_index = col_index_reg;
  assign col_data = {col_circ_reg, col_field_reg};
  assign col_last = (col_index_reg == image_c_last);
  assign degree_we = degree_valid_reg;
  assign degree_index = degree_index_reg;
  assign row_degree = row_count_reg[degree_row_reg][`KL_DEG_W-1:0];
  assign col_degree = col_count_reg[degree_col_reg][`KL_VDEG_W-1:0];
  assign link_we = link_we_reg;
  assign link_index = link_index_reg;
  assign link_data = link_data_reg;

endmodule
