// Synchronous FIFO with first-word fall-through
//
// The head entry is copied into an output register, so m_data comes straight
// from flops. A push into a full FIFO is accepted in a cycle that also pops.
module kl_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                      clk,
    input                      rst_n,
    input                      s_valid,
    output                     s_ready,
    input  [    WIDTH - 1 : 0] s_data,
    output                     m_valid,
    input                      m_ready,
    output [    WIDTH - 1 : 0] m_data,
    output [$clog2(DEPTH) : 0] count
);

  localparam AW = $clog2(DEPTH);

  reg [WIDTH - 1 : 0] memory[0 : DEPTH - 1];
  reg [WIDTH - 1 : 0] head_reg;
  reg [AW - 1 : 0] read_ptr_reg;
  reg [AW - 1 : 0] write_ptr_reg;
  reg [AW : 0] count_reg;

  wire pop = m_valid && m_ready;
  wire push = s_valid && s_ready;
  wire [AW - 1 : 0] read_ptr_next = read_ptr_reg + 1'b1;

  // count_reg reaches DEPTH, a power of two, only when full
  assign s_ready = !count_reg[AW] || m_ready;
  assign m_valid = (count_reg != {(AW + 1) {1'b0}});
  assign m_data  = head_reg;
  assign count   = count_reg;

  // storage
  always @(posedge clk) begin
    if (push) memory[write_ptr_reg] <= s_data;
  end

  // head register: the incoming word when the FIFO is or becomes empty,
  // otherwise the next stored word
  always @(posedge clk) begin
    if (push && (count_reg == {(AW + 1) {1'b0}} || (pop && count_reg == 1))) begin
      head_reg <= s_data;
    end else if (pop && count_reg > 1) begin
      head_reg <= memory[read_ptr_next];
    end
  end

  // pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {AW{1'b0}};
      write_ptr_reg <= {AW{1'b0}};
      count_reg     <= {(AW + 1) {1'b0}};
    end else begin
      if (pop) read_ptr_reg <= read_ptr_next;
      if (push) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

endmodule
