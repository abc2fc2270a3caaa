// Chip select assertions for kl_ram_1r1w

// The checks reach down into the wrapper they are bound into, to the pins of
// each macro.
// verilog_format: off
`pragma diagnostic ignore="-Wupward-name"
// verilog_format: on

module kl_ram_1r1w_chk #(
    parameter integer WIDTH       = 8,
    parameter integer DEPTH       = 64,
    parameter integer SHAPE       = -1,
    parameter integer MACRO_WORDS = 64,
    parameter integer MACRO_BITS  = 8,
    parameter integer AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input          clk,
    input          rd_en,
    input [AW-1:0] rd_addr,
    input          wr_en,
    input [AW-1:0] wr_addr
);

  localparam integer MACRO_AW = $clog2(MACRO_WORDS);
  localparam integer COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = AW + MACRO_AW;

  // a macro port is enabled only to read or write a word of its own row
  if (SHAPE >= 0) begin : g_select
    wire [ROW_W-1:0] read_row = {{MACRO_AW{1'b0}}, rd_addr} >> MACRO_AW;
    wire [ROW_W-1:0] write_row = {{MACRO_AW{1'b0}}, wr_addr} >> MACRO_AW;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(unsigned'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        wire read_select;
        wire write_select;

        case (SHAPE)
          0: begin : g_shape
            assign read_select  = g_macros.g_row[row].g_column[column].g_128x64.u_macro.ren_in;
            assign write_select = g_macros.g_row[row].g_column[column].g_128x64.u_macro.wen_in;
          end
          1: begin : g_shape
            assign read_select  = g_macros.g_row[row].g_column[column].g_64x64.u_macro.ren_in;
            assign write_select = g_macros.g_row[row].g_column[column].g_64x64.u_macro.wen_in;
          end
          default:
          begin : g_shape
            assign read_select  = g_macros.g_row[row].g_column[column].g_32x46.u_macro.ren_in;
            assign write_select = g_macros.g_row[row].g_column[column].g_32x46.u_macro.wen_in;
          end
        endcase

        a_read_select_on_read :
        assert property (@(posedge clk) read_select |-> rd_en && read_row == ROW_ID)
        else
          $error("kl_ram_1r1w: macro row %0d column %0d read enable without a read", row, column);

        a_write_select_on_write :
        assert property (@(posedge clk) write_select |-> wr_en && write_row == ROW_ID)
        else
          $error("kl_ram_1r1w: macro row %0d column %0d write enable without a write", row, column);
      end
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic warn="-Wupward-name"
// verilog_format: on

bind kl_ram_1r1w kl_ram_1r1w_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .SHAPE      (SHAPE),
    .MACRO_WORDS(shape_words(SHAPE)),
    .MACRO_BITS (shape_bits(SHAPE))
) u_kl_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
