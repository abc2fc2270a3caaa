// Dual-port flop RAM for small tables
module kl_ram_dp #(
    parameter WIDTH = 8,
    parameter DEPTH = 64
) (
    input                                              clk,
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

  reg [WIDTH - 1 : 0] memory[0 : DEPTH - 1];
  reg [WIDTH - 1 : 0] a_rdata_reg;
  reg [WIDTH - 1 : 0] b_rdata_reg;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Reads go through a power-of-two view with zero words past DEPTH, so an
  // address past the end reads 0 in every tool.
  wire [WIDTH - 1 : 0] stored[0 : (1 << AW) - 1];
  genvar word;

  generate
    for (word = 0; word < (1 << AW); word = word + 1) begin : g_word
      if (word < DEPTH) begin : g_used
        assign stored[word] = memory[word];
      end else begin : g_pad
        assign stored[word] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // writes
  always @(posedge clk) begin
    if (a_en && a_we) memory[a_addr] <= a_wdata;
    if (b_en && b_we) memory[b_addr] <= b_wdata;
  end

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
