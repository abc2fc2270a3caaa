// Start of checking, included in the body of every bound checker

// Checks begin at the first reset edge. The reset register can power up high,
// so the logic may run one edge from random state before its first reset.
bit reset_seen = 1'b0;
always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
wire checked_rst_n = rst_n && reset_seen;
