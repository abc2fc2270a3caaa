// Assertions for kl_ram_dp
module kl_ram_dp_chk #(
    parameter DEPTH = 64
) (
    input                                             clk,
    input                                             a_en,
    input                                             a_we,
    input [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] a_addr,
    input                                             b_en,
    input                                             b_we,
    input [((DEPTH > 1) ? $clog2(DEPTH) : 1) - 1 : 0] b_addr
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [AW : 0] LIMIT = (AW + 1)'(DEPTH);

  // Both ports writing one word in one cycle leave it undefined.
  a_no_write_collision :
  assert property (@(posedge clk) !(a_en && a_we && b_en && b_we && a_addr == b_addr))
  else $error("kl_ram_dp: both ports write address %0d", a_addr);

  a_address_range :
  assert property (@(posedge clk)
      (a_en -> {1'b0, a_addr} < LIMIT) && (b_en -> {1'b0, b_addr} < LIMIT))
  else $error("kl_ram_dp: address beyond depth %0d", DEPTH);

endmodule

bind kl_ram_dp kl_ram_dp_chk #(
    .DEPTH(DEPTH)
) u_kl_ram_dp_chk (
    .clk   (clk),
    .a_en  (a_en),
    .a_we  (a_we),
    .a_addr(a_addr),
    .b_en  (b_en),
    .b_we  (b_we),
    .b_addr(b_addr)
);
