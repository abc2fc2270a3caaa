// Chip select assertions for kl_ram_1p

// The checks reach down into the wrapper they are bound into, to the pins of
// each macro.
// verilog_format: off
`pragma diagnostic ignore="-Wupward-name"
// verilog_format: on

module kl_ram_1p_chk #(
    parameter integer WIDTH       = 8,
    parameter integer DEPTH       = 64,
    parameter integer SHAPE       = -1,
    parameter integer MACRO_WORDS = 64,
    parameter integer MACRO_BITS  = 8,
    parameter integer AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input          clk,
    input          en,
    input          we,
    input [AW-1:0] addr
);

  localparam integer MACRO_AW = $clog2(MACRO_WORDS);
  localparam integer COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = AW + MACRO_AW;

  // a macro is selected only to read or write a word of its own row
  if (SHAPE >= 0) begin : g_select
    wire [ROW_W-1:0] row_addressed = {{MACRO_AW{1'b0}}, addr} >> MACRO_AW;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(unsigned'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        wire select;
        wire write_enable;

        case (SHAPE)
          0: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_256x256.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_256x256.u_macro.we_in;
          end
          1: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_64x256.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_64x256.u_macro.we_in;
          end
          2: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_2048x39.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_2048x39.u_macro.we_in;
          end
          3: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_256x32.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_256x32.u_macro.we_in;
          end
          4: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_256x34.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_256x34.u_macro.we_in;
          end
          5: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_128x64.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_128x64.u_macro.we_in;
          end
          6: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_64x21.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_64x21.u_macro.we_in;
          end
          7: begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_64x25.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_64x25.u_macro.we_in;
          end
          default:
          begin : g_shape
            assign select = g_macros.g_row[row].g_column[column].g_64x28.u_macro.ce_in;
            assign write_enable = g_macros.g_row[row].g_column[column].g_64x28.u_macro.we_in;
          end
        endcase

        a_select_on_access :
        assert property (@(posedge clk) select |-> en && write_enable == we && row_addressed == ROW_ID)
        else $error("kl_ram_1p: macro row %0d column %0d selected without its access", row, column);
      end
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic warn="-Wupward-name"
// verilog_format: on

bind kl_ram_1p kl_ram_1p_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .SHAPE      (SHAPE),
    .MACRO_WORDS(shape_words(SHAPE)),
    .MACRO_BITS (shape_bits(SHAPE))
) u_kl_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
