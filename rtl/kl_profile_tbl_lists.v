`include "kl_defs.vh"

// Circulant lists of the four profile slots in flops
//
// A load writes the slot being loaded: the row-order fields four at a time as
// header beats arrive, then the row flags, the column-order entries, the
// column links and the degrees one entry a cycle as the checks pass over the
// lists. Every entry has its own clock gates for the row fields, the column
// fields, the links and the degrees, under one gate for the slot, and its
// flags keep plain enables. Three read ports serve the checks, and list ports
// A and B read any slot combinationally, with the indices past the 48 entries
// read as 0.
module kl_profile_tbl_lists #(
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire test_en,

    // writes into the slot being loaded
    input wire [                        `KL_SLOT_W-1:0] load_slot,
    input wire                                          fields_we,
    input wire [                        `KL_CIRC_W-1:0] fields_base,
    input wire [                4*`KL_RE_FIRST_BIT-1:0] fields_data,
    input wire                                          row_flags_we,
    input wire [                        `KL_CIRC_W-1:0] row_flags_index,
    input wire                                          row_first,
    input wire                                          row_last,
    input wire                                          row_prev_last,
    input wire                                          col_we,
    input wire [                        `KL_CIRC_W-1:0] col_index,
    input wire [        `KL_COL_ENTRY_W-`KL_VDEG_W-3:0] col_data,
    input wire                                          col_first,
    input wire                                          col_last,
    input wire                                          col_prev_last,
    input wire                                          degree_we,
    input wire [                        `KL_CIRC_W-1:0] degree_index,
    input wire [                         `KL_DEG_W-1:0] row_degree,
    input wire [                        `KL_VDEG_W-1:0] col_degree,
    input wire                                          link_we,
    input wire [                        `KL_CIRC_W-1:0] link_index,
    input wire [`KL_ROW_ENTRY_W-`KL_RE_OTHER_A_LSB-1:0] link_data,

    // reads of the slot being loaded
    input  wire [      `KL_CIRC_W-1:0] check_row_index,
    output wire [`KL_RE_FIRST_BIT-1:0] check_row_fields,
    input  wire [      `KL_CIRC_W-1:0] check_circ_index,
    output wire [`KL_RE_FIRST_BIT-1:0] check_circ_fields,
    input  wire [      `KL_CIRC_W-1:0] check_col_index,
    output wire [       `KL_COL_W-1:0] check_col,

    // list ports
    input  wire [     `KL_SLOT_W-1:0] a_slot,
    input  wire [     `KL_CIRC_W-1:0] a_index,
    output wire [`KL_ROW_ENTRY_W-1:0] a_row_entry,
    output wire [`KL_COL_ENTRY_W-1:0] a_col_entry,
    input  wire [     `KL_SLOT_W-1:0] b_slot,
    input  wire [     `KL_CIRC_W-1:0] b_index,
    output wire [`KL_ROW_ENTRY_W-1:0] b_row_entry
);

  localparam integer SLOTS = `KL_SLOTS;
  localparam integer CIRC = `KL_CIRC_MAX;
  localparam integer SPAN = 1 << `KL_CIRC_W;
  localparam integer ROW_W = `KL_ROW_ENTRY_W;
  localparam integer COL_W = `KL_COL_ENTRY_W;
  localparam integer ROW_FIELD_W = `KL_RE_FIRST_BIT;
  localparam integer LINK_W = ROW_W - `KL_RE_OTHER_A_LSB;
  localparam integer COL_FIELD_W = COL_W - `KL_VDEG_W - 2;

  // entries by {slot, index}, the unused indices of a slot tied to 0
  wire [ROW_W-1:0] row_entry[0:SLOTS*SPAN-1];
  wire [COL_W-1:0] col_entry[0:SLOTS*SPAN-1];
  wire [ROW_FIELD_W-1:0] row_fields[0:SLOTS*SPAN-1];
  wire [`KL_COL_W-1:0] col_column[0:SLOTS*SPAN-1];

  genvar slot;
  genvar index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [`KL_SLOT_W-1:0] SLOT_ID = slot;
      wire here = (load_slot == SLOT_ID);
      wire slot_clk;

      kl_clock_gate u_slot_gate (
          .clk    (clk),
          .en     (here && (fields_we || col_we || link_we || degree_we)),
          .test_en(test_en),
          .gclk   (slot_clk)
      );

      for (index = 0; index < SPAN; index = index + 1) begin : g_entry
        if (index < CIRC) begin : g_used
          localparam [`KL_CIRC_W-1:0] INDEX_ID = index;
          localparam [`KL_CIRC_W-1:0] NEXT_ID = index + 1;
          localparam [`KL_CIRC_W-1:0] BASE_ID = index - (index % 4);
          reg [ROW_FIELD_W-1:0] row_field_reg;
          reg row_first_reg;
          reg row_last_reg;
          reg [`KL_DEG_W-1:0] row_deg_reg;
          reg [LINK_W-1:0] link_reg;
          reg [COL_FIELD_W-1:0] col_field_reg;
          reg col_first_reg;
          reg col_last_reg;
          reg [`KL_VDEG_W-1:0] col_deg_reg;

          wire fields_here = fields_we && here && (fields_base == BASE_ID);
          wire row_here = row_flags_we && here && (row_flags_index == INDEX_ID);
          wire row_next = row_flags_we && here && (row_flags_index == NEXT_ID);
          wire col_here = col_we && here && (col_index == INDEX_ID);
          wire col_next = col_we && here && (col_index == NEXT_ID);
          wire link_here = link_we && here && (link_index == INDEX_ID);
          wire degree_here = degree_we && here && (degree_index == INDEX_ID);
          wire fields_clk;
          wire col_clk;
          wire link_clk;
          wire degree_clk;

          kl_clock_gate u_fields_gate (
              .clk    (slot_clk),
              .en     (fields_here),
              .test_en(test_en),
              .gclk   (fields_clk)
          );

          kl_clock_gate u_col_gate (
              .clk    (slot_clk),
              .en     (col_here),
              .test_en(test_en),
              .gclk   (col_clk)
          );

          kl_clock_gate u_link_gate (
              .clk    (slot_clk),
              .en     (link_here),
              .test_en(test_en),
              .gclk   (link_clk)
          );

          kl_clock_gate u_degree_gate (
              .clk    (slot_clk),
              .en     (degree_here),
              .test_en(test_en),
              .gclk   (degree_clk)
          );

          always @(posedge fields_clk) begin
            row_field_reg <= fields_data[(index%4)*ROW_FIELD_W+:ROW_FIELD_W];
          end

          always @(posedge col_clk) begin
            col_field_reg <= col_data;
            col_first_reg <= col_first;
          end

          always @(posedge link_clk) begin
            link_reg <= link_data;
          end

          always @(posedge degree_clk) begin
            row_deg_reg <= row_degree;
            col_deg_reg <= col_degree;
          end

          // flags
          always @(posedge clk) begin
            if (row_here) row_first_reg <= row_first;
            if (row_here) row_last_reg <= row_last;
            else if (row_next) row_last_reg <= row_prev_last;
            if (col_here) col_last_reg <= col_last;
            else if (col_next) col_last_reg <= col_prev_last;
          end

          assign row_entry[slot*SPAN+index] = {
            link_reg, row_deg_reg, row_last_reg, row_first_reg, row_field_reg
          };
          assign col_entry[slot*SPAN+index] = {
            col_deg_reg, col_last_reg, col_first_reg, col_field_reg
          };
          assign row_fields[slot*SPAN+index] = row_field_reg;
          assign col_column[slot*SPAN+index] = col_field_reg[`KL_CE_COL_LSB+:`KL_COL_W];
        end else begin : g_unused
          assign row_entry[slot*SPAN+index]  = {ROW_W{1'b0}};
          assign col_entry[slot*SPAN+index]  = {COL_W{1'b0}};
          assign row_fields[slot*SPAN+index] = {ROW_FIELD_W{1'b0}};
          assign col_column[slot*SPAN+index] = {`KL_COL_W{1'b0}};
        end
      end
    end
  endgenerate

  // check reads
  assign check_row_fields = row_fields[{load_slot, check_row_index}];
  assign check_circ_fields = row_fields[{load_slot, check_circ_index}];
  assign check_col = col_column[{load_slot, check_col_index}];

  // list ports
  assign a_row_entry = row_entry[{a_slot, a_index}];
  assign a_col_entry = col_entry[{a_slot, a_index}];
  assign b_row_entry = row_entry[{b_slot, b_index}];

endmodule
