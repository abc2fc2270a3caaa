// Ping-pong lookup table in flops with combinational read ports
//
// Each of the two banks is a flat bit vector loaded one LOAD_W word at a time.
// Every word of every bank has its own clock gate, opened by the write that
// loads it, so the stored bits have no hold mux and see no clock between
// loads. The word gates of a bank hang under one bank gate, so their clock
// pins only toggle while that bank loads. The bank select sits at the stored
// bits, one 2:1 mux per bit, so each read port is a single mux tree over the
// selected entries.
module kl_flop_table #(
    parameter ENTRY_W = 5,
    parameter ENTRIES = 1024,
    parameter READ_PORTS = 2,
    parameter LOAD_W = 256
) (
    input clk,
    input test_en,
    input load_en,
    input load_bank,
    input [((ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W > 1 ? $clog2(
(ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W
) : 1) - 1 : 0] load_word,
    input [LOAD_W - 1 : 0] load_data,
    input read_bank,
    input [READ_PORTS * $clog2(ENTRIES) - 1 : 0] rd_addr,
    output [READ_PORTS * ENTRY_W - 1 : 0] rd_data
);

  localparam WORDS = (ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W;
  localparam WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam BITS = ENTRY_W * ENTRIES;
  localparam ENTRY_AW = $clog2(ENTRIES);

  wire [BITS - 1 : 0] bank0;
  wire [BITS - 1 : 0] bank1;
  wire [BITS - 1 : 0] selected = read_bank ? bank1 : bank0;
  wire [ENTRY_W - 1 : 0] entry[0 : (1 << ENTRY_AW) - 1];

  // bank gates
  wire bank0_load = load_en && !load_bank;
  wire bank1_load = load_en && load_bank;
  wire bank0_clk;
  wire bank1_clk;

  kl_clock_gate u_bank0_gate (
      .clk    (clk),
      .en     (bank0_load),
      .test_en(test_en),
      .gclk   (bank0_clk)
  );

  kl_clock_gate u_bank1_gate (
      .clk    (clk),
      .en     (bank1_load),
      .test_en(test_en),
      .gclk   (bank1_clk)
  );

  genvar word;
  genvar index;
  genvar port;
  generate

    // word gates under the bank gates
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [WORD_AW - 1 : 0] WORD_ID = word;
      localparam LOW = word * LOAD_W;
      localparam SPAN = (BITS - LOW < LOAD_W) ? BITS - LOW : LOAD_W;
      wire hit = (load_word == WORD_ID);
      wire word0_clk;
      wire word1_clk;
      reg [SPAN - 1 : 0] bank0_reg;
      reg [SPAN - 1 : 0] bank1_reg;

      kl_clock_gate u_word0_gate (
          .clk    (bank0_clk),
          .en     (bank0_load && hit),
          .test_en(test_en),
          .gclk   (word0_clk)
      );

      kl_clock_gate u_word1_gate (
          .clk    (bank1_clk),
          .en     (bank1_load && hit),
          .test_en(test_en),
          .gclk   (word1_clk)
      );

      // the padding of the last word is not stored
      always @(posedge word0_clk) begin
        bank0_reg <= load_data[SPAN-1:0];
      end

      always @(posedge word1_clk) begin
        bank1_reg <= load_data[SPAN-1:0];
      end

      assign bank0[LOW+:SPAN] = bank0_reg;
      assign bank1[LOW+:SPAN] = bank1_reg;
    end

    // entries of the selected bank, zero past ENTRIES
    for (index = 0; index < (1 << ENTRY_AW); index = index + 1) begin : g_entry
      if (index < ENTRIES) begin : g_used
        assign entry[index] = selected[index*ENTRY_W+:ENTRY_W];
      end else begin : g_pad
        assign entry[index] = {ENTRY_W{1'b0}};
      end
    end

    // read ports
    for (port = 0; port < READ_PORTS; port = port + 1) begin : g_port
      assign rd_data[port*ENTRY_W+:ENTRY_W] = entry[rd_addr[port*ENTRY_AW+:ENTRY_AW]];
    end
  endgenerate

endmodule
