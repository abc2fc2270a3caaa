// Frontend working table in flops, loaded a word at a time behind one clock
// gate per word under a table gate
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
    input  wire                           test_en,
    input  wire                           load_en,
    input  wire [            WORD_AW-1:0] load_word,
    input  wire [             WORD_W-1:0] load_data,
    input  wire [READ_PORTS*ENTRY_AW-1:0] rd_addr,
    output wire [ READ_PORTS*ENTRY_W-1:0] rd_data
);

  wire [WORDS*WORD_W-1:0] stored;
  wire [     ENTRY_W-1:0] entry     [0:ENTRIES-1];

  // table gate
  wire                    table_clk;

  kl_clock_gate u_table_gate (
      .clk    (clk),
      .en     (load_en),
      .test_en(test_en),
      .gclk   (table_clk)
  );

  genvar word;
  genvar index;
  genvar port;
  generate

    // word loads, each behind its own gate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [WORD_AW-1:0] WORD_ID = word;
      wire word_clk;
      reg [WORD_W-1:0] word_reg;

      kl_clock_gate u_gate (
          .clk    (table_clk),
          .en     (load_en && load_word == WORD_ID),
          .test_en(test_en),
          .gclk   (word_clk)
      );

      // Keep the word registers apart, because synthesis joins equal registers
      // and the combine table is held twice with the same words.
      (* keep *)
      always @(posedge word_clk) begin
        word_reg <= load_data;
      end

      assign stored[word*WORD_W+:WORD_W] = word_reg;
    end

    for (index = 0; index < ENTRIES; index = index + 1) begin : g_entry
      assign entry[index] = stored[index*ENTRY_W+:ENTRY_W];
    end

    // read ports
    for (port = 0; port < READ_PORTS; port = port + 1) begin : g_port
      assign rd_data[port*ENTRY_W+:ENTRY_W] = entry[rd_addr[port*ENTRY_AW+:ENTRY_AW]];
    end
  endgenerate

endmodule
