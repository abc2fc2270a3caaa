// Word store of the flop RAM wrappers
//
// Every word has its own clock gate, opened by the write of that word, so the
// stored bits have no hold mux. The word gates of a row of 16 words hang under
// a row gate and the row gates under a write gate, so an idle memory toggles
// one gate and a write toggles the gates of one row.
module kl_ram_flops #(
    parameter WIDTH = 8,
    parameter DEPTH = 64
) (
    input                                              clk,
    input                                              test_en,
    input                                              wr_en,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] wr_addr,
    input  [                            WIDTH - 1 : 0] wr_data,
    output [                    DEPTH * WIDTH - 1 : 0] words
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam ROW_WORDS = 16;
  localparam COLUMN_W = 4;
  localparam ROWS = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
  localparam ROW_W = (AW > COLUMN_W) ? AW - COLUMN_W : 1;
  localparam WIDE_W = ROW_W + COLUMN_W;

  // address split
  wire [WIDE_W + AW - 1 : 0] addr_wide = {{WIDE_W{1'b0}}, wr_addr};
  wire [ROW_W - 1 : 0] row = addr_wide[COLUMN_W+:ROW_W];
  wire [COLUMN_W - 1 : 0] column = addr_wide[COLUMN_W-1:0];

  // write gate
  wire write_clk;

  kl_clock_gate u_write_gate (
      .clk    (clk),
      .en     (wr_en),
      .test_en(test_en),
      .gclk   (write_clk)
  );

  genvar row_index;
  genvar word;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      localparam [ROW_W - 1 : 0] ROW_ID = row_index;
      wire row_hit = wr_en && (row == ROW_ID);
      wire row_clk;

      // The column is masked per row, so a write only toggles the word
      // decode of its own row.
      wire [COLUMN_W - 1 : 0] row_column = row_hit ? column : {COLUMN_W{1'b0}};

      kl_clock_gate u_row_gate (
          .clk    (write_clk),
          .en     (row_hit),
          .test_en(test_en),
          .gclk   (row_clk)
      );

      for (word = 0; word < ROW_WORDS; word = word + 1) begin : g_word
        if (row_index * ROW_WORDS + word < DEPTH) begin : g_used
          localparam [COLUMN_W - 1 : 0] COLUMN_ID = word;
          localparam INDEX = row_index * ROW_WORDS + word;
          reg [WIDTH - 1 : 0] word_reg;
          wire word_clk;

          kl_clock_gate u_word_gate (
              .clk    (row_clk),
              .en     (row_hit && (row_column == COLUMN_ID)),
              .test_en(test_en),
              .gclk   (word_clk)
          );

          always @(posedge word_clk) begin
            word_reg <= wr_data;
          end

          assign words[INDEX*WIDTH+:WIDTH] = word_reg;
        end
      end
    end
  endgenerate

endmodule
