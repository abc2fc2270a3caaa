// Frontend working table in flops, loaded a word at a time
`include "kl_defs.vh"

module kl_frontend_table #(
    parameter integer ENTRY_W = 6,
    parameter integer ENTRIES = 256,
    parameter integer READ_PORTS = 2,
    parameter integer WORD_W = `KL_TBL_DW,
    parameter integer WORDS = (ENTRY_W * ENTRIES + WORD_W - 1) / WORD_W,
    parameter integer WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1,
    parameter integer ENTRY_AW = $clog2(ENTRIES)
) (
    input  wire                           clk,
    input  wire                           load_en,
    input  wire [            WORD_AW-1:0] load_word,
    input  wire [             WORD_W-1:0] load_data,
    input  wire [READ_PORTS*ENTRY_AW-1:0] rd_addr,
    output wire [ READ_PORTS*ENTRY_W-1:0] rd_data
);

  reg  [WORDS*WORD_W-1:0] table_reg;
  wire [     ENTRY_W-1:0] entry     [0:ENTRIES-1];

  genvar word;
  genvar index;
  genvar port;
  generate

    // word-enabled loads
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [WORD_AW-1:0] WORD_ID = word;

      always @(posedge clk) begin
        if (load_en && load_word == WORD_ID) table_reg[word*WORD_W+:WORD_W] <= load_data;
      end
    end

    for (index = 0; index < ENTRIES; index = index + 1) begin : g_entry
      assign entry[index] = table_reg[index*ENTRY_W+:ENTRY_W];
    end

    // read ports
    for (port = 0; port < READ_PORTS; port = port + 1) begin : g_port
      assign rd_data[port*ENTRY_W+:ENTRY_W] = entry[rd_addr[port*ENTRY_AW+:ENTRY_AW]];
    end
  endgenerate

endmodule
