// One-read one-write RAM wrapper
//
// Arrays over 4,096 bits are tiled from the ASAP7 fakeregfile macro shape that
// gives the smallest total macro area, the rest are built from flops with one
// clock gate per word (kl_ram_flops). Read data is registered and holds
// between reads. A read and a write of one address in the same cycle return
// the old data.
module kl_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input                                              clk,
    input                                              test_en,
    input                                              rd_en,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] rd_addr,
    output [                            WIDTH - 1 : 0] rd_data,
    input                                              wr_en,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] wr_addr,
    input  [                            WIDTH - 1 : 0] wr_data
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam SHAPE_SET = 1;

  `include "kl_ram_shape.vh"

  generate
    if (SHAPE < 0) begin : g_flops
      reg [WIDTH - 1 : 0] rd_data_reg;

      // Reads go through a power-of-two view with zero words past DEPTH, so
      // an address past the end reads 0 in every tool.
      wire [WIDTH - 1 : 0] stored[0 : (1 << AW) - 1];
      wire [DEPTH * WIDTH - 1 : 0] words;
      genvar word;

      kl_ram_flops #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_words (
          .clk    (clk),
          .test_en(test_en),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .words  (words)
      );

      for (word = 0; word < (1 << AW); word = word + 1) begin : g_word
        if (word < DEPTH) begin : g_used
          assign stored[word] = words[word*WIDTH+:WIDTH];
        end else begin : g_pad
          assign stored[word] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rd_en) rd_data_reg <= stored[rd_addr];
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros
      localparam MACRO_AW = $clog2(MACRO_WORDS);
      localparam COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam ROW_W = (ROWS > 2) ? $clog2(ROWS) : 1;
      localparam PADDED_W = COLUMNS * MACRO_BITS;

      // address split
      wire [AW + MACRO_AW - 1 : 0] rd_addr_wide = {{MACRO_AW{1'b0}}, rd_addr};
      wire [AW + MACRO_AW - 1 : 0] wr_addr_wide = {{MACRO_AW{1'b0}}, wr_addr};
      wire [MACRO_AW - 1 : 0] macro_rd_addr = rd_addr_wide[MACRO_AW-1:0];
      wire [MACRO_AW - 1 : 0] macro_wr_addr = wr_addr_wide[MACRO_AW-1:0];
      wire [AW + ROW_W - 1 : 0] rd_row_wide = {{ROW_W{1'b0}}, rd_addr} >> MACRO_AW;
      wire [AW + ROW_W - 1 : 0] wr_row_wide = {{ROW_W{1'b0}}, wr_addr} >> MACRO_AW;
      wire [ROW_W - 1 : 0] rd_row = rd_row_wide[ROW_W-1:0];
      wire [ROW_W - 1 : 0] wr_row = wr_row_wide[ROW_W-1:0];
      wire [PADDED_W + WIDTH - 1 : 0] wr_data_wide = {{PADDED_W{1'b0}}, wr_data};
      wire [PADDED_W - 1 : 0] macro_wr_data = wr_data_wide[PADDED_W-1:0];
      wire [MACRO_BITS - 1 : 0] write_mask = {MACRO_BITS{1'b1}};

      // row of the last read
      reg [ROW_W - 1 : 0] read_row_reg;

      always @(posedge clk) begin
        if (rd_en) read_row_reg <= rd_row;
      end

      wire [ROWS * PADDED_W - 1 : 0] tile_rdata_all;
      wire [PADDED_W - 1 : 0] row_rdata[0 : (1 << ROW_W) - 1];
      genvar row_index;
      genvar column;

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W - 1 : 0] ROW_ID = row_index;
        wire read_select = rd_en && (rd_row == ROW_ID);
        wire write_select = wr_en && (wr_row == ROW_ID);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_BITS - 1 : 0] tile_wdata = macro_wr_data[column*MACRO_BITS+:MACRO_BITS];
          wire [MACRO_BITS - 1 : 0] tile_rdata;

          case (SHAPE)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wdata),
                  .wmask_in (write_mask)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wdata),
                  .wmask_in (write_mask)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wdata),
                  .wmask_in (write_mask)
              );
            end
          endcase

          assign tile_rdata_all[(row_index*COLUMNS+column)*MACRO_BITS+:MACRO_BITS] = tile_rdata;
        end

        assign row_rdata[row_index] = tile_rdata_all[row_index*PADDED_W+:PADDED_W];
      end

      for (row_index = ROWS; row_index < (1 << ROW_W); row_index = row_index + 1) begin : g_pad
        assign row_rdata[row_index] = {PADDED_W{1'b0}};
      end

      wire [PADDED_W - 1 : 0] read_wide = row_rdata[read_row_reg];
      assign rd_data = read_wide[WIDTH-1:0];
    end
  endgenerate

endmodule
