// Reset register: the block's logic takes rst_n one clock late
module kl_reset_reg (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_out
);

  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  assign rst_n_out = rst_n_reg;

endmodule
