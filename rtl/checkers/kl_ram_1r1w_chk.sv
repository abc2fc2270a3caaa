// Chip select assertions for kl_ram_1r1w

// The checks read the read and write enables that a macro-built wrapper
// drives onto the macros of each row, by upward names into the wrapper. They
// name no macro instance, because a build without the macro models could not
// resolve one.
// verilog_format: off
`pragma diagnostic ignore="-Wupward-name"
// verilog_format: on

module kl_ram_1r1w_chk #(
    parameter integer DEPTH       = 64,
    parameter integer SHAPE       = -1,
    parameter integer MACRO_WORDS = 64,
    parameter integer AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input          clk,
    input          rd_en,
    input [AW-1:0] rd_addr,
    input          wr_en,
    input [AW-1:0] wr_addr
);

  localparam integer MACRO_AW = $clog2(MACRO_WORDS);
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = AW + MACRO_AW;

  // a macro port is enabled only to read or write a word of its own row
  if (SHAPE >= 0) begin : g_select
    wire [ROW_W-1:0] read_row = {{MACRO_AW{1'b0}}, rd_addr} >> MACRO_AW;
    wire [ROW_W-1:0] write_row = {{MACRO_AW{1'b0}}, wr_addr} >> MACRO_AW;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(unsigned'(row));

      // ren_in and wen_in of every macro in the row
      wire read_select = g_macros.g_row[row].read_select;
      wire write_select = g_macros.g_row[row].write_select;

      a_read_select_on_read :
      assert property (@(posedge clk) read_select |-> rd_en && read_row == ROW_ID)
      else $error("kl_ram_1r1w: macro row %0d read enable without a read", row);

      a_write_select_on_write :
      assert property (@(posedge clk) write_select |-> wr_en && write_row == ROW_ID)
      else $error("kl_ram_1r1w: macro row %0d write enable without a write", row);
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic warn="-Wupward-name"
// verilog_format: on

bind kl_ram_1r1w kl_ram_1r1w_chk #(
    .DEPTH      (DEPTH),
    .SHAPE      (SHAPE),
    .MACRO_WORDS(MACRO_WORDS)
) u_kl_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
