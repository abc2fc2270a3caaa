// Population count as a balanced adder tree
module kl_popcount #(
    parameter N = 16
) (
    input  [            N - 1 : 0] in,
    output [$clog2(N + 1) - 1 : 0] count
);

  localparam CW = $clog2(N + 1);
  localparam LEVELS = (N > 1) ? $clog2(N) : 1;

  // operands left at each level of the tree
  function integer width_at(input integer tree_level);
    integer index;
    begin
      width_at = N;
      for (index = 0; index < tree_level; index = index + 1) width_at = (width_at + 1) / 2;
    end
  endfunction

  // every level holds up to N partial sums of CW bits
  wire [N * CW - 1 : 0] sums[0 : LEVELS];

  genvar level;
  genvar slot;
  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_leaf
      assign sums[0][slot*CW+:CW] = {{(CW - 1) {1'b0}}, in[slot]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam INPUTS = width_at(level);
      localparam OUTPUTS = width_at(level + 1);

      for (slot = 0; slot < N; slot = slot + 1) begin : g_slot
        if (slot < OUTPUTS && 2 * slot + 1 < INPUTS) begin : g_add
          assign sums[level+1][slot*CW+:CW] = sums[level][2*slot*CW+:CW]
              + sums[level][(2*slot+1)*CW+:CW];
        end else if (slot < OUTPUTS) begin : g_pass
          assign sums[level+1][slot*CW+:CW] = sums[level][2*slot*CW+:CW];
        end else begin : g_zero
          assign sums[level+1][slot*CW+:CW] = {CW{1'b0}};
        end
      end
    end
  endgenerate

  assign count = sums[LEVELS][CW-1:0];

endmodule
