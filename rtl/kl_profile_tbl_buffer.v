`include "kl_defs.vh"

// Table words of a profile load on their way to the stores. Words are written
// into a one-read one-write RAM and read ahead into a two-entry FIFO, so the
// store port sees them from flops. There is no input ready: the unit asks for
// image beats only while it has room for them, so a push always finds a place.
module kl_profile_tbl_buffer #(
    parameter integer WIDTH = 271,
    parameter integer DEPTH = 32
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
  wire             out_ready;
  wire [      1:0] out_count;
  wire             pop = m_valid && m_ready;

  // Read ahead only if the word will find a FIFO place at the edge it
  // arrives, counting the word still in the RAM's output register.
  wire [      2:0] out_after = {1'b0, out_count} + {2'b00, read_valid_reg} - {2'b00, pop};
  wire             read = (stored_reg != {(AW + 1) {1'b0}}) && (out_after <= 3'd1);

  kl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .test_en(test_en),
      .rd_en  (read),
      .rd_addr(read_ptr_reg),
      .rd_data(ram_data),
      .wr_en  (s_valid),
      .wr_addr(write_ptr_reg),
      .wr_data(s_data)
  );

  kl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid_reg),
      .s_ready(out_ready),
      .s_data (ram_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (out_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg  <= {AW{1'b0}};
      read_ptr_reg   <= {AW{1'b0}};
      stored_reg     <= {(AW + 1) {1'b0}};
      read_valid_reg <= 1'b0;
      count_reg      <= {(AW + 1) {1'b0}};
    end else begin
      if (s_valid) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (read) read_ptr_reg <= read_ptr_reg + 1'b1;

      if (s_valid && !read) stored_reg <= stored_reg + 1'b1;
      else if (!s_valid && read) stored_reg <= stored_reg - 1'b1;

      read_valid_reg <= read;

      if (s_valid && !pop) count_reg <= count_reg + 1'b1;
      else if (!s_valid && pop) count_reg <= count_reg - 1'b1;
    end
  end

  assign count = count_reg;

endmodule
