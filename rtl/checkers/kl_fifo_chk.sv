// Assertions for kl_fifo
module kl_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                     clk,
    input                     rst_n,
    input                     s_valid,
    input                     s_ready,
    input [      WIDTH - 1:0] s_data,
    input                     m_valid,
    input                     m_ready,
    input [      WIDTH - 1:0] m_data,
    input [$clog2(DEPTH) : 0] count
);

  `include "kl_chk_start.svh"

  localparam CW = $clog2(DEPTH) + 1;
  localparam [CW - 1:0] FULL = CW'(DEPTH);

  // the pointers and the full flag assume a power-of-two depth
  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0)
      $fatal(1, "kl_fifo: DEPTH %0d is not a power of two", DEPTH);
  end

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n) count <= FULL)
  else $error("kl_fifo: count %0d above depth", count);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (push && count == FULL) |-> pop)
  else $error("kl_fifo: push into a full FIFO without a pop");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_valid == (count != '0))
  else $error("kl_fifo: m_valid disagrees with count %0d", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!checked_rst_n) ##1 $past(
      checked_rst_n
  ) |-> count == $past(
      count
  ) + CW'($past(
      push
  )) - CW'($past(
      pop
  )))
  else $error("kl_fifo: count stepped wrongly");

  a_ready :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_ready == (count != FULL || m_ready))
  else $error("kl_fifo: s_ready disagrees with count %0d", count);

  // order against a copy of the words pushed
  localparam AW = $clog2(DEPTH);

  logic [WIDTH - 1:0] model_memory[DEPTH];
  logic [AW - 1:0] model_read_reg;
  logic [AW - 1:0] model_write_reg;
  logic [CW - 1:0] model_count_reg;

  always @(posedge clk) begin
    if (push) model_memory[model_write_reg] <= s_data;
  end

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      model_read_reg  <= '0;
      model_write_reg <= '0;
      model_count_reg <= '0;
    end else begin
      if (pop) model_read_reg <= model_read_reg + 1'b1;
      if (push) model_write_reg <= model_write_reg + 1'b1;
      model_count_reg <= model_count_reg + CW'(push) - CW'(pop);
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_valid |-> model_count_reg != '0 && m_data === model_memory[model_read_reg])
  else $error("kl_fifo: head word is not the oldest word pushed");

  // handshake stability on both sides
  a_m_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_valid && !m_ready) |=> (m_valid && m_data == $past(
      m_data
  )))
  else $error("kl_fifo: output changed while stalled");

  a_s_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && s_valid && !s_ready) |=> (s_valid && s_data == $past(
      s_data
  )))
  else $error("kl_fifo: sender changed its word while stalled");

endmodule

bind kl_fifo kl_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kl_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
