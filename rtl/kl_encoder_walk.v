`include "kl_defs.vh"

// Rate-matching walk of the encoder output
//
// The symbols a base column sends are always a prefix of the column, so we
// first walk the columns once, one a cycle, to get each prefix length and the
// column and offset of circular buffer position K0, then link every column to
// the next one that sends anything. The generator then cuts the transmission
// into segments of up to LANES symbols that never cross a column prefix end.
module kl_encoder_walk #(
    parameter integer LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                     start,
    input wire                     stop,
    input wire [      `KL_Z_W-1:0] z,
    input wire [     `KL_NB_W-1:0] nb,
    input wire [     `KL_NB_W-1:0] info_cols,
    input wire [`KL_SYM_IDX_W-1:0] info_end,
    input wire [`KL_SYM_IDX_W-1:0] parity_end,
    input wire [   `KL_NB_MAX-1:0] punct,
    input wire [    `KL_LEN_W-1:0] k0,
    input wire [    `KL_LEN_W-1:0] e,

    output wire                         seg_valid,
    input  wire                         seg_ready,
    output wire [        `KL_COL_W-1:0] seg_col,
    output wire [      `KL_SHIFT_W-1:0] seg_offset,
    output wire [$clog2(LANES + 1)-1:0] seg_count,
    output wire                         seg_last,
    output wire                         done,
    output wire                         idle
);

  localparam integer COLS = `KL_NB_MAX;
  localparam integer IDX_W = `KL_SYM_IDX_W;
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam [LANE_CNT_W-1:0] ALL_LANES = LANES[LANE_CNT_W-1:0];

  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_LEN = 3'd1;
  localparam [2:0] W_FLUSH = 3'd2;
  localparam [2:0] W_LINK = 3'd3;
  localparam [2:0] W_BACK = 3'd4;
  localparam [2:0] W_INIT = 3'd5;
  localparam [2:0] W_GEN = 3'd6;

  reg [2:0] state_reg;
  reg [`KL_COL_W:0] col_reg;
  reg [IDX_W-1:0] base_reg;

  reg len_valid_reg;
  reg [`KL_COL_W-1:0] len_col_reg;
  reg [`KL_Z_W-1:0] len_reg;

  reg [`KL_Z_W-1:0] prefix_reg[0:COLS-1];
  reg [COLS-1:0] sends_reg;
  reg [`KL_COL_W-1:0] next_col_reg[0:COLS-1];
  reg [IDX_W-1:0] cum_reg;
  reg found_reg;
  reg first_found_reg;
  reg [`KL_COL_W-1:0] first_col_reg;
  reg [`KL_COL_W-1:0] start_col_reg;
  reg [`KL_SHIFT_W-1:0] start_offset_reg;
  reg [`KL_COL_W-1:0] link_reg;

  reg [`KL_COL_W-1:0] cur_col_reg;
  reg [`KL_SHIFT_W-1:0] cur_offset_reg;
  reg [`KL_Z_W-1:0] room_reg;
  reg [`KL_COL_W-1:0] next_reg;
  reg [`KL_LEN_W-1:0] left_reg;

  wire [`KL_COL_W-1:0] col = col_reg[`KL_COL_W-1:0];
  wire last_col = (col_reg == nb - 1'b1);

  // prefix length of the column at col_reg
  wire [IDX_W-1:0] limit = (col_reg < info_cols) ? info_end : parity_end;
  wire [IDX_W:0] diff = {1'b0, limit} - {1'b0, base_reg};
  wire [IDX_W:0] z_wide = {{(IDX_W + 1 - `KL_Z_W) {1'b0}}, z};
  wire [`KL_Z_W-1:0] prefix = (punct[col] || diff[IDX_W] || diff == {(IDX_W + 1) {1'b0}}) ?
      {`KL_Z_W{1'b0}} : (diff >= z_wide) ? z : diff[`KL_Z_W-1:0];

  // circular buffer position of the next column
  wire [IDX_W-1:0] len_wide = {{(IDX_W - `KL_Z_W) {1'b0}}, len_reg};
  wire [IDX_W-1:0] cum_next = cum_reg + len_wide;
  wire [`KL_LEN_W-1:0] cum_next_wide = {{(`KL_LEN_W - IDX_W) {1'b0}}, cum_next};
  wire [`KL_SHIFT_W-1:0] start_offset = k0[`KL_SHIFT_W-1:0] - cum_reg[`KL_SHIFT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg <= W_IDLE;
      len_valid_reg <= 1'b0;
    end else begin
      len_valid_reg <= (state_reg == W_LEN);
      if (start) begin
        state_reg <= W_LEN;
      end else begin
        case (state_reg)
          W_LEN:   if (last_col) state_reg <= W_FLUSH;
          W_FLUSH: state_reg <= W_LINK;
          W_LINK:  state_reg <= W_BACK;
          W_BACK:  if (col_reg == {(`KL_COL_W + 1) {1'b0}}) state_reg <= W_INIT;
          W_INIT:  state_reg <= W_GEN;
          default: state_reg <= state_reg;
        endcase
      end
    end
  end

  // forward walk
  always @(posedge clk) begin
    if (start) begin
      col_reg  <= {(`KL_COL_W + 1) {1'b0}};
      base_reg <= {IDX_W{1'b0}};
    end else if (state_reg == W_LEN) begin
      col_reg  <= last_col ? col_reg : col_reg + 1'b1;
      base_reg <= base_reg + z_wide[IDX_W-1:0];
    end else if (state_reg == W_BACK) begin
      col_reg <= col_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == W_LEN) begin
      len_col_reg <= col;
      len_reg <= prefix;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      cum_reg <= {IDX_W{1'b0}};
      found_reg <= 1'b0;
      first_found_reg <= 1'b0;
      sends_reg <= {COLS{1'b0}};
    end else if (len_valid_reg) begin
      prefix_reg[len_col_reg] <= len_reg;
      sends_reg[len_col_reg] <= (len_reg != {`KL_Z_W{1'b0}});
      cum_reg <= cum_next;
      if (!found_reg && k0 < cum_next_wide) begin
        found_reg <= 1'b1;
        start_col_reg <= len_col_reg;
        start_offset_reg <= start_offset;
      end
      if (!first_found_reg && len_reg != {`KL_Z_W{1'b0}}) begin
        first_found_reg <= 1'b1;
        first_col_reg   <= len_col_reg;
      end
    end
  end

  // backward walk: each column learns the next column that sends, with a wrap
  always @(posedge clk) begin
    if (state_reg == W_LINK) begin
      link_reg <= first_col_reg;
    end else if (state_reg == W_BACK) begin
      next_col_reg[col] <= link_reg;
      if (sends_reg[col]) link_reg <= col;
    end
  end

  // segments
  wire [LANE_CNT_W-1:0] room_count = (room_reg < {{(`KL_Z_W - LANE_CNT_W) {1'b0}}, ALL_LANES}) ?
      room_reg[LANE_CNT_W-1:0] : ALL_LANES;
  wire [`KL_LEN_W-1:0] room_count_wide = {{(`KL_LEN_W - LANE_CNT_W) {1'b0}}, room_count};
  wire [LANE_CNT_W-1:0] count = (left_reg < room_count_wide) ? left_reg[LANE_CNT_W-1:0] :
      room_count;
  wire [`KL_Z_W-1:0] count_z = {{(`KL_Z_W - LANE_CNT_W) {1'b0}}, count};
  wire [`KL_LEN_W-1:0] count_len = {{(`KL_LEN_W - LANE_CNT_W) {1'b0}}, count};
  wire column_end = (count_z == room_reg);
  wire seg_accept = seg_valid && seg_ready;

  always @(posedge clk) begin
    if (state_reg == W_INIT) begin
      cur_col_reg <= start_col_reg;
      cur_offset_reg <= start_offset_reg;
      room_reg <= prefix_reg[start_col_reg] - {1'b0, start_offset_reg};
      next_reg <= next_col_reg[start_col_reg];
    end else if (seg_accept) begin
      if (column_end) begin
        cur_col_reg <= next_reg;
        cur_offset_reg <= {`KL_SHIFT_W{1'b0}};
        room_reg <= prefix_reg[next_reg];
        next_reg <= next_col_reg[next_reg];
      end else begin
        cur_offset_reg <= cur_offset_reg + count_z[`KL_SHIFT_W-1:0];
        room_reg <= room_reg - count_z;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) left_reg <= {`KL_LEN_W{1'b0}};
    else if (state_reg == W_INIT) left_reg <= e;
    else if (seg_accept) left_reg <= left_reg - count_len;
  end

  assign seg_valid = (state_reg == W_GEN) && (left_reg != {`KL_LEN_W{1'b0}});
  assign seg_col = cur_col_reg;
  assign seg_offset = cur_offset_reg;
  assign seg_count = count;
  assign seg_last = (left_reg == count_len);
  assign done = (state_reg == W_GEN) && (left_reg == {`KL_LEN_W{1'b0}});
  assign idle = (state_reg == W_IDLE);

endmodule
