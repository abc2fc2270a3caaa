`include "kl_defs.vh"

// Read-ahead buffer of a DMA read client. Words are written into a one-read
// one-write RAM and read ahead into a two-entry FIFO, so the reader sees them
// from flops. There is no input ready, because the client asks only for words
// it has room for. With PASS set, a word skips the RAM while nothing is held:
// it leaves in the cycle it arrives if the reader takes it, or goes straight
// into the FIFO.
module kl_dma_read_buffer #(
    parameter integer WIDTH = `KL_AXI_DW,
    parameter integer DEPTH = 128,
    parameter integer PASS = 0
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [$clog2(DEPTH):0] count
);

  localparam integer AW = $clog2(DEPTH);

  reg  [   AW-1:0] write_ptr_reg;
  reg  [   AW-1:0] read_ptr_reg;
  reg  [     AW:0] stored_reg;
  reg              read_valid_reg;
  reg  [     AW:0] count_reg;

  wire [WIDTH-1:0] ram_data;
  wire             fifo_ready;
  wire             fifo_valid;
  wire [WIDTH-1:0] fifo_data;
  wire [      1:0] fifo_count;
  wire             fifo_pop = fifo_valid && m_ready;

  // Word paths. A word passes when nothing is held and the reader takes it,
  // goes into the FIFO when the RAM holds nothing, and into the RAM otherwise.
  wire             held_none = (stored_reg == {(AW + 1) {1'b0}}) && !read_valid_reg;
  wire             pass = (PASS != 0) && s_valid && held_none && !fifo_valid && m_ready;
  wire [      2:0] fifo_after = {1'b0, fifo_count} + {2'b00, read_valid_reg} - {2'b00, fifo_pop};
  wire             direct = (PASS != 0) && s_valid && held_none && !pass && (fifo_after <= 3'd1);
  wire             write = s_valid && !pass && !direct;

  // Read ahead only if the word will find a FIFO place at the edge it
  // arrives, counting the word still in the RAM's output register.
  wire             read = (stored_reg != {(AW + 1) {1'b0}}) && (fifo_after <= 3'd1);

  kl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .test_en(test_en),
      .rd_en  (read),
      .rd_addr(read_ptr_reg),
      .rd_data(ram_data),
      .wr_en  (write),
      .wr_addr(write_ptr_reg),
      .wr_data(s_data)
  );

  kl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid_reg || direct),
      .s_ready(fifo_ready),
      .s_data (read_valid_reg ? ram_data : s_data),
      .m_valid(fifo_valid),
      .m_ready(m_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg  <= {AW{1'b0}};
      read_ptr_reg   <= {AW{1'b0}};
      stored_reg     <= {(AW + 1) {1'b0}};
      read_valid_reg <= 1'b0;
      count_reg      <= {(AW + 1) {1'b0}};
    end else begin
      if (write) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (read) read_ptr_reg <= read_ptr_reg + 1'b1;

      if (write && !read) stored_reg <= stored_reg + 1'b1;
      else if (!write && read) stored_reg <= stored_reg - 1'b1;

      read_valid_reg <= read;

      if (s_valid && !pass && !fifo_pop) count_reg <= count_reg + 1'b1;
      else if (!(s_valid && !pass) && fifo_pop) count_reg <= count_reg - 1'b1;
    end
  end

  assign m_valid = fifo_valid || ((PASS != 0) && s_valid && held_none);
  assign m_data = (PASS == 0 || fifo_valid) ? fifo_data : s_data;
  assign count = count_reg;

endmodule
