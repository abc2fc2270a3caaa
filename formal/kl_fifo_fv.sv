// Formal harness for kl_fifo: no overflow, no underflow, data out in order
module kl_fifo_fv #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  localparam integer CW = $clog2(DEPTH) + 1;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;

  kl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  // reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Occupancy kept by the harness
  logic [CW:0] level_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) level_reg <= '0;
    else level_reg <= level_reg + push - pop;
  end

  // One word, picked at random when pushed, is followed to the output. Its
  // place counts the words ahead of it and drops by one at every pop.
  logic             tracking_reg;
  logic [WIDTH-1:0] tracked_data_reg;
  logic [   CW-1:0] ahead_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (!tracking_reg && push && pick) begin
      tracking_reg     <= 1'b1;
      tracked_data_reg <= s_data;
      ahead_reg        <= count - pop;
    end else if (tracking_reg && pop) begin
      if (ahead_reg == '0) tracking_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // Properties

  p_count :
  assert property (@(posedge clk) !live || (count == level_reg && count <= DEPTH));

  p_valid :
  assert property (@(posedge clk) !live || m_valid == (count != '0));

  p_ready :
  assert property (@(posedge clk) !live || s_ready == (count < DEPTH || m_ready));

  p_in_order :
  assert property (@(posedge clk) !(live && tracking_reg && ahead_reg == '0) ||
                   (m_valid && m_data == tracked_data_reg));

  p_place :
  assert property (@(posedge clk) !(live && tracking_reg) || ahead_reg < count);

  // Invariants that make the proof inductive, each proven like the above
  localparam integer AW = $clog2(DEPTH);
  wire [AW-1:0] read_ptr = dut.read_ptr_reg;
  wire [AW-1:0] write_ptr = dut.write_ptr_reg;
  logic [WIDTH-1:0] oldest_word;
  logic [WIDTH-1:0] tracked_word;

  always_comb begin
    oldest_word  = dut.memory[read_ptr];
    tracked_word = dut.memory[AW'(read_ptr+ahead_reg)];
  end

  i_pointers :
  assert property (@(posedge clk) !live || write_ptr == AW'(read_ptr + count));

  i_head :
  assert property (@(posedge clk) !(live && count != '0) || dut.head_reg == oldest_word);

  i_tracked :
  assert property (@(posedge clk) !(live && tracking_reg) || tracked_word == tracked_data_reg);

  // reachability
  c_full_pop :
  cover property (@(posedge clk) live && count == DEPTH && push && pop);

  c_tracked_out :
  cover property (@(posedge clk) live && tracking_reg && ahead_reg == '0 && pop && count == DEPTH);

endmodule
