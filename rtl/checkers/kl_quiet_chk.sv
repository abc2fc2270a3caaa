// Enables of one clock gate, RAM or lane, low while the block must be quiet
module kl_quiet_chk #(
    parameter integer ENABLES = 1
) (
    input wire               clk,
    input wire               quiet_required,
    input wire [ENABLES-1:0] enables
);

  a_quiet :
  assert property (@(posedge clk) quiet_required |-> enables == '0)
  else $error("%m: enables %b while the block must be quiet", enables);

endmodule
