// Dual-port flop RAM for small tables
//
// Every word has its own clock gate, under a write gate shared by both ports.
// When both ports write one word in a cycle, port B wins.
module kl_ram_dp #(
    parameter WIDTH = 8,
    parameter DEPTH = 64
) (
    input                                              clk,
    input                                              test_en,
    input                                              a_en,
    input                                              a_we,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] a_addr,
    input  [                            WIDTH - 1 : 0] a_wdata,
    output [                            WIDTH - 1 : 0] a_rdata,
    input                                              b_en,
    input                                              b_we,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] b_addr,
    input  [                            WIDTH - 1 : 0] b_wdata,
    output [                            WIDTH - 1 : 0] b_rdata
);

  reg [WIDTH - 1 : 0] a_rdata_reg;
  reg [WIDTH - 1 : 0] b_rdata_reg;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Reads go through a power-of-two view with zero words past DEPTH, so an
  // address past the end reads 0 in every tool.
  wire [WIDTH - 1 : 0] stored[0 : (1 << AW) - 1];
  genvar word;

  // one gate per word under a write gate
  wire write_clk;

  kl_clock_gate u_write_gate (
      .clk    (clk),
      .en     ((a_en && a_we) || (b_en && b_we)),
      .test_en(test_en),
      .gclk   (write_clk)
  );

  generate
    for (word = 0; word < (1 << AW); word = word + 1) begin : g_word
      if (word < DEPTH) begin : g_used
        localparam [AW - 1 : 0] WORD_ID = word;
        wire a_hit = a_en && a_we && a_addr == WORD_ID;
        wire b_hit = b_en && b_we && b_addr == WORD_ID;
        reg [WIDTH - 1 : 0] word_reg;
        wire word_clk;

        kl_clock_gate u_gate (
            .clk    (write_clk),
            .en     (a_hit || b_hit),
            .test_en(test_en),
            .gclk   (word_clk)
        );

        always @(posedge word_clk) begin
          word_reg <= b_hit ? b_wdata : a_wdata;
        end

        assign stored[word] = word_reg;
      end else begin : g_pad
        assign stored[word] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // registered reads
  always @(posedge clk) begin
    if (a_en && !a_we) a_rdata_reg <= stored[a_addr];
  end

  always @(posedge clk) begin
    if (b_en && !b_we) b_rdata_reg <= stored[b_addr];
  end

  assign a_rdata = a_rdata_reg;
  assign b_rdata = b_rdata_reg;

endmodule
