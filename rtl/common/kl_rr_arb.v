// Round-robin arbiter: the requester after the last grant has the highest
// priority. The pointer moves only when the grant is used.
module kl_rr_arb #(
    parameter integer N = 4,
    parameter integer INDEX_W = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] request,
    input  wire               advance,
    output reg  [      N-1:0] grant,
    output reg  [INDEX_W-1:0] grant_index
);

  reg     [N-1:0] last_reg;
  reg     [N-1:0] after_last;
  reg             seen;

  integer         k;
  always @(*) begin
    // requesters above the last grant
    seen = 1'b0;
    for (k = 0; k < N; k = k + 1) begin
      after_last[k] = seen;
      seen = seen || last_reg[k];
    end

    // lowest of those, else lowest overall
    grant = {N{1'b0}};
    grant_index = {INDEX_W{1'b0}};
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (request[k]) begin
        grant = {N{1'b0}};
        grant[k] = 1'b1;
        grant_index = k[INDEX_W-1:0];
      end
    end
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (request[k] && after_last[k]) begin
        grant = {N{1'b0}};
        grant[k] = 1'b1;
        grant_index = k[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) last_reg <= {1'b1, {(N - 1) {1'b0}}};
    else if (advance && (request != {N{1'b0}})) last_reg <= grant;
  end

endmodule
