// Assertions for kl_dma_read_buffer
module kl_dma_read_buffer_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 32,
    parameter integer PASS = 0,
    parameter integer AW = 5
) (
    input wire clk,
    input wire rst_n,

    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [     AW:0] count,

    // internal
    input wire [AW:0] stored_reg,
    input wire        read_valid_reg,
    input wire        read,
    input wire        write,
    input wire        direct,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        fifo_ready,
    input wire [ 1:0] fifo_count
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0)
      $fatal(1, "kl_dma_read_buffer: DEPTH %0d is not a power of two", DEPTH);
  end

  // no push into a full RAM, and no read of an empty one
  a_ram_room :
  assert property (write |-> int'(stored_reg) < DEPTH || read);
  a_ram_range :
  assert property (int'(stored_reg) <= DEPTH);
  a_read_stored :
  assert property (read |-> stored_reg != '0);

  // a word read ahead or sent straight on always finds a FIFO place, and
  // only one of them comes in a cycle
  a_fifo_room :
  assert property ((read_valid_reg || direct) |-> fifo_ready);
  a_one_fifo_source :
  assert property (!(read_valid_reg && direct));

  // without PASS every word goes through the RAM
  if (PASS == 0) begin : g_no_pass
    a_pass_off :
    assert property (!pass && !direct && (write == s_valid));
  end

  // every word held is in the RAM, in its read register or in the FIFO
  a_count_parts :
  assert property (int'(count) == int'(stored_reg) + int'(read_valid_reg) + int'(fifo_count));
  a_count_range :
  assert property (int'(count) <= DEPTH);

  // words leave in the order they came, a word passing straight through
  // in the cycle it arrives
  logic [WIDTH-1:0] words[$];

  always @(posedge clk) begin
    if (!checked_rst_n) words.delete();
    else begin
      if (s_valid) words.push_back(s_data);
      if (m_valid && m_ready) begin
        a_order :
        assert (words.size() != 0 && m_data == words[0])
        else $error("kl_dma_read_buffer: word out of order");
        if (words.size() != 0) void'(words.pop_front());
      end
    end
  end

endmodule

bind kl_dma_read_buffer kl_dma_read_buffer_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PASS (PASS),
    .AW   (AW)
) u_kl_dma_read_buffer_chk (.*);
