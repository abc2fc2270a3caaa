`include "kl_defs.vh"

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
    input wire [  LANES*GF_M_MAX-1:0] in_symbols,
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

  reg [ACC_W-1:0] acc_reg;
  reg [FILL_W-1:0] fill_reg;
  reg flush_reg;

  // pack to m bits a symbol
  reg [GROUP_BITS-1:0] packed_bits;
  wire [FILL_W-1:0] bits;
  wire [FILL_W-1:0] count_wide = {{(FILL_W - LANE_CNT_W) {1'b0}}, in_count};
  integer lane;

  generate
    if (GF_M_MAX > 4) begin : g_pack_wide
      always @(*) begin
        packed_bits = {GROUP_BITS{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          case (gf_m)
            3'd2: packed_bits[2*lane+:2] = in_symbols[SYM_W*lane+:2];
            3'd3: packed_bits[3*lane+:3] = in_symbols[SYM_W*lane+:3];
            3'd5: packed_bits[5*lane+:5] = in_symbols[SYM_W*lane+:5];
            3'd6: packed_bits[6*lane+:6] = in_symbols[SYM_W*lane+:6];
            default: packed_bits[4*lane+:4] = in_symbols[SYM_W*lane+:4];
          endcase
        end
      end

      assign bits = (gf_m == 3'd2) ? (count_wide << 1) :
          (gf_m == 3'd3) ? ((count_wide << 1) + count_wide) :
          (gf_m == 3'd5) ? ((count_wide << 2) + count_wide) :
          (gf_m == 3'd6) ? ((count_wide << 2) + (count_wide << 1)) : (count_wide << 2);
    end else begin : g_pack
      always @(*) begin
        packed_bits = {GROUP_BITS{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          case (gf_m)
            3'd2: packed_bits[2*lane+:2] = in_symbols[SYM_W*lane+:2];
            3'd3: packed_bits[3*lane+:3] = in_symbols[SYM_W*lane+:3];
            default: packed_bits[4*lane+:4] = in_symbols[SYM_W*lane+:4];
          endcase
        end
      end

      assign bits = (gf_m == 3'd2) ? (count_wide << 1) :
          (gf_m == 3'd3) ? ((count_wide << 1) + count_wide) : (count_wide << 2);
    end
  endgenerate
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
