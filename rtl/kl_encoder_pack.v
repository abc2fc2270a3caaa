`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// Symbol segments to transmission beats
//
// Each segment of up to LANES symbols is packed to m bits a symbol and
// appended to a bit accumulator, and every full 128 bits leave as a beat. The
// last segment flushes what is left as a short beat whose strobes stop after
// its last byte. When the last segment also fills a beat, the short beat
// follows in the next cycle. Beats leave from an output register. Only the
// short beat of a flush waits for out_ready, every other beat relies on the
// caller's credit check, so segments must stop while the sink is short of room.
module kl_encoder_pack #(
    parameter integer LANES = 16,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                  start,
    input wire [`KL_GF_M_W-1:0] gf_m,

    input wire                         in_valid,
    input wire [   LANES*GF_M_MAX-1:0] in_symbols,
    input wire [$clog2(LANES + 1)-1:0] in_count,
    input wire                         in_last,

    output wire                  out_valid,
    output wire [`KL_AXI_DW-1:0] out_data,
    output wire [`KL_AXI_SW-1:0] out_strb,
    input  wire                  out_ready,
    output wire                  flush_pending
);

  localparam integer SYM_W = GF_M_MAX;
  localparam integer GROUP_BITS = LANES * SYM_W;
  localparam integer BEAT_W = `KL_AXI_DW;
  localparam integer ACC_W = BEAT_W + GROUP_BITS;
  localparam integer FILL_W = $clog2(ACC_W + 1);
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam [FILL_W-1:0] BEAT_BITS = BEAT_W[FILL_W-1:0];

  // GF(32) and GF(64) symbol widths, held at GF_M_MAX on a build without
  // those fields, so that the selects of their dead arms stay in range
  localparam integer SYM_W_5 = (SYM_W < 5) ? SYM_W : 5;
  localparam integer SYM_W_6 = (SYM_W < 6) ? SYM_W : 6;

  reg [ACC_W-1:0] acc_reg;
  reg [FILL_W-1:0] fill_reg;
  reg flush_reg;

  // pack to m bits a symbol
  reg [GROUP_BITS-1:0] packed_bits;
  wire [FILL_W-1:0] bits;
  wire [FILL_W-1:0] count_wide = {{(FILL_W - LANE_CNT_W) {1'b0}}, in_count};
  integer lane;

  always @(*) begin
    packed_bits = {GROUP_BITS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (gf_m == 3'd2) packed_bits[2*lane+:2] = in_symbols[SYM_W*lane+:2];
      else if (gf_m == 3'd3) packed_bits[3*lane+:3] = in_symbols[SYM_W*lane+:3];
      else if (GF_M_MAX >= 5 && gf_m == 3'd5)
        packed_bits[SYM_W_5*lane+:SYM_W_5] = in_symbols[SYM_W*lane+:SYM_W_5];
      else if (GF_M_MAX >= 6 && gf_m == 3'd6)
        packed_bits[SYM_W_6*lane+:SYM_W_6] = in_symbols[SYM_W*lane+:SYM_W_6];
      else packed_bits[4*lane+:4] = in_symbols[SYM_W*lane+:4];
    end
  end

  assign bits = `KL_SYM_BITS(gf_m, count_wide);

  wire [GROUP_BITS-1:0] bit_mask = ~({GROUP_BITS{1'b1}} << bits);
  wire [ACC_W-1:0] merged = acc_reg | ({{BEAT_W{1'b0}}, packed_bits & bit_mask} << fill_reg);
  wire [FILL_W-1:0] total = fill_reg + bits;
  wire full = (total >= BEAT_BITS);
  wire [FILL_W-1:0] total_left = total - BEAT_BITS;

  // strobes of a short beat
  wire [FILL_W-1:0] short_fill = flush_reg ? fill_reg : total;
  wire [FILL_W-1:0] short_bytes = (short_fill + {{(FILL_W - 3) {1'b0}}, 3'd7}) >> 3;
  wire [`KL_AXI_SW-1:0] short_strb = ~({`KL_AXI_SW{1'b1}} << short_bytes);

  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [`KL_AXI_SW-1:0] out_strb_reg;

  wire out_free = !out_valid_reg || out_ready;
  wire flush_now = flush_reg && out_free;
  wire push_full = in_valid && full;
  wire push_short = flush_now || (in_valid && in_last && !full && total != {FILL_W{1'b0}});
  wire push = push_full || push_short;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      acc_reg   <= {ACC_W{1'b0}};
      fill_reg  <= {FILL_W{1'b0}};
      flush_reg <= 1'b0;
    end else if (flush_reg) begin
      if (flush_now) begin
        acc_reg   <= {ACC_W{1'b0}};
        fill_reg  <= {FILL_W{1'b0}};
        flush_reg <= 1'b0;
      end
    end else if (in_valid) begin
      if (in_last && !full) begin
        acc_reg  <= {ACC_W{1'b0}};
        fill_reg <= {FILL_W{1'b0}};
      end else if (full) begin
        acc_reg   <= merged >> BEAT_W;
        fill_reg  <= total_left;
        flush_reg <= in_last && (total_left != {FILL_W{1'b0}});
      end else begin
        acc_reg  <= merged;
        fill_reg <= total;
      end
    end
  end

  // output register
  always @(posedge clk) begin
    if (!rst_n || start) out_valid_reg <= 1'b0;
    else if (out_free) out_valid_reg <= push;
  end

  always @(posedge clk) begin
    if (push && out_free) begin
      out_data_reg <= flush_reg ? acc_reg[BEAT_W-1:0] : merged[BEAT_W-1:0];
      out_strb_reg <= push_full ? {`KL_AXI_SW{1'b1}} : short_strb;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data = out_data_reg;
  assign out_strb = out_strb_reg;
  assign flush_pending = flush_reg;

endmodule
