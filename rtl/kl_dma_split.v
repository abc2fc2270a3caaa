`include "kl_defs.vh"

// Holds one client request and hands it out as bursts of at most 16 beats
// that never cross a 4 KB boundary. The size of the next burst is computed a
// cycle ahead from registered state, so a client offers a burst at most every
// second cycle.
module kl_dma_split (
    input wire clk,
    input wire rst_n,

    // client request
    input  wire                  req_valid,
    output wire                  req_ready,
    input  wire [`KL_ADDR_W-5:0] req_line,
    input  wire [ `KL_LEN_W-1:0] req_beats,
    input  wire                  req_room,

    // next burst
    output wire                  burst_valid,
    input  wire                  burst_take,
    output wire [`KL_ADDR_W-1:0] burst_addr,
    output wire [           4:0] burst_beats,
    output wire                  burst_last
);

  localparam integer LINE_W = `KL_ADDR_W - 4;
  localparam integer PAGE_LINES = 256;

  reg                  active_reg;
  reg                  sized_reg;
  reg  [   LINE_W-1:0] line_reg;
  reg  [`KL_LEN_W-1:0] left_reg;
  reg  [          4:0] beats_reg;
  reg                  last_reg;

  wire                 accept = req_valid && req_ready;
  assign req_ready = rst_n && !active_reg && req_room;

  // beats to the 4 KB boundary and to the end of the request
  wire [8:0] page_left = PAGE_LINES[8:0] - {1'b0, line_reg[7:0]};
  wire [4:0] capped_left = (left_reg > `KL_BURST_MAX) ? `KL_BURST_MAX : left_reg[4:0];
  wire [4:0] beats_next = ({4'd0, capped_left} > page_left) ? page_left[4:0] : capped_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      sized_reg  <= 1'b0;
    end else if (accept) begin
      active_reg <= (req_beats != {`KL_LEN_W{1'b0}});
      sized_reg  <= 1'b0;
    end else if (burst_take) begin
      active_reg <= !last_reg;
      sized_reg  <= 1'b0;
    end else if (active_reg) begin
      sized_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      line_reg <= req_line;
      left_reg <= req_beats;
    end else if (burst_take) begin
      line_reg <= line_reg + {{(LINE_W - 5) {1'b0}}, beats_reg};
      left_reg <= left_reg - {{(`KL_LEN_W - 5) {1'b0}}, beats_reg};
    end
  end

  always @(posedge clk) begin
    if (active_reg && !sized_reg && !burst_take) begin
      beats_reg <= beats_next;
      last_reg  <= (left_reg == {{(`KL_LEN_W - 5) {1'b0}}, beats_next});
    end
  end

  assign burst_valid = active_reg && sized_reg;
  assign burst_addr  = {line_reg, 4'd0};
  assign burst_beats = beats_reg;
  assign burst_last  = last_reg;

endmodule
