// Chip select assertions for kl_ram_1p

// The checks read the chip select that a macro-built wrapper drives onto the
// macros of each row, by an upward name into the wrapper. They name no macro
// instance, because a build without the macro models could not resolve one.
// verilog_format: off
`pragma diagnostic ignore="-Wupward-name"
// verilog_format: on

module kl_ram_1p_chk #(
    parameter integer DEPTH       = 64,
    parameter integer SHAPE       = -1,
    parameter integer MACRO_WORDS = 64,
    parameter integer AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input          clk,
    input          en,
    input [AW-1:0] addr
);

  localparam integer MACRO_AW = $clog2(MACRO_WORDS);
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = AW + MACRO_AW;

  // a macro is selected only to read or write a word of its own row
  if (SHAPE >= 0) begin : g_select
    wire [ROW_W-1:0] row_addressed = {{MACRO_AW{1'b0}}, addr} >> MACRO_AW;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(unsigned'(row));

      // ce_in of every macro in the row
      wire select = g_macros.g_row[row].select;

      a_select_on_access :
      assert property (@(posedge clk) select |-> en && row_addressed == ROW_ID)
      else $error("kl_ram_1p: macro row %0d selected without its access", row);
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic warn="-Wupward-name"
// verilog_format: on

bind kl_ram_1p kl_ram_1p_chk #(
    .DEPTH      (DEPTH),
    .SHAPE      (SHAPE),
    .MACRO_WORDS(MACRO_WORDS)
) u_kl_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
