// One-port RAM wrapper
//
// Arrays over 4,096 bits are tiled from the ASAP7 fakeram7 macro shape that
// gives the smallest total macro area, the rest are built from flops with one
// clock gate per word (kl_ram_flops). A read returns data the cycle after
// it and the data holds until the next read, whatever is written meanwhile.
// Only the macros of the addressed row see a chip select.
module kl_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input                                              clk,
    input                                              test_en,
    input                                              en,
    input                                              we,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] addr,
    input  [                            WIDTH - 1 : 0] wdata,
    output [                            WIDTH - 1 : 0] rdata
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam SHAPE_SET = 0;

  `include "kl_ram_shape.vh"

  generate
    if (SHAPE < 0) begin : g_flops
      reg [WIDTH - 1 : 0] rdata_reg;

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
          .wr_en  (en && we),
          .wr_addr(addr),
          .wr_data(wdata),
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
        if (en && !we) rdata_reg <= stored[addr];
      end

      assign rdata = rdata_reg;

    end else begin : g_macros
      localparam MACRO_AW = $clog2(MACRO_WORDS);
      localparam COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam ROW_W = (ROWS > 2) ? $clog2(ROWS) : 1;
      localparam PADDED_W = COLUMNS * MACRO_BITS;

      // address split
      wire [AW + MACRO_AW - 1 : 0] addr_wide = {{MACRO_AW{1'b0}}, addr};
      wire [MACRO_AW - 1 : 0] macro_addr = addr_wide[MACRO_AW-1:0];
      wire [AW + ROW_W - 1 : 0] row_wide = {{ROW_W{1'b0}}, addr} >> MACRO_AW;
      wire [ROW_W - 1 : 0] row = row_wide[ROW_W-1:0];
      wire [PADDED_W + WIDTH - 1 : 0] wdata_wide = {{PADDED_W{1'b0}}, wdata};
      wire [PADDED_W - 1 : 0] macro_wdata = wdata_wide[PADDED_W-1:0];

      // row of the last read
      reg [ROW_W - 1 : 0] read_row_reg;

      always @(posedge clk) begin
        if (en && !we) read_row_reg <= row;
      end

      wire [ROWS * PADDED_W - 1 : 0] tile_rdata_all;
      wire [PADDED_W - 1 : 0] row_rdata[0 : (1 << ROW_W) - 1];
      genvar row_index;
      genvar column;

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W - 1 : 0] ROW_ID = row_index;
        wire select = en && (row == ROW_ID);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_BITS - 1 : 0] tile_wdata = macro_wdata[column*MACRO_BITS+:MACRO_BITS];
          wire [MACRO_BITS - 1 : 0] tile_rdata;

          case (SHAPE)
            0: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            5: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            6: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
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
      assign rdata = read_wide[WIDTH-1:0];
    end
  endgenerate

endmodule
