// Start of checking, included in the body of every bound checker

// Checks begin at the first reset edge. The reset register can power up high,
// so the logic may run one edge from random state before its first reset.
bit reset_seen = 1'b0;
always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
wire checked_rst_n = rst_n && reset_seen;

// A disable reads the current value of checked_rst_n, and the reset register
// changes it right at the clock edge. So the attempt that starts at the edge
// where the logic is reset is not disabled by a reset of one edge, and its
// sampled values are those from before the reset. A property that goes from
// that edge on to the next one (|=>, ##N, or $past in the later cycle) must
// take the sampled checked_rst_n into its antecedent or into its $past terms.
