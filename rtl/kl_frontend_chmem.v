`include "kl_defs.vh"

// Ping-pong channel memory. Each half has LANES one-read-one-write banks. The
// frontend owns the read and write ports of the half it fills, and the
// decoder reads the other half through its own port.
module kl_frontend_chmem #(
    parameter integer LANES  = 16,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES)
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // frontend side
    input  wire                      fill_active,
    input  wire                      fill_half,
    input  wire [         LANES-1:0] fe_rd_en,
    input  wire [  LANES*SYM_AW-1:0] fe_rd_addr,
    output wire [LANES*`KL_CH_W-1:0] fe_rd_data,
    input  wire [         LANES-1:0] fe_wr_en,
    input  wire [  LANES*SYM_AW-1:0] fe_wr_addr,
    input  wire [LANES*`KL_CH_W-1:0] fe_wr_data,

    // decoder side
    input  wire [         LANES-1:0] ch_rd_en,
    input  wire                      ch_rd_half,
    input  wire [  LANES*SYM_AW-1:0] ch_rd_addr,
    output wire [LANES*`KL_CH_W-1:0] ch_rd_data
);

  localparam integer SYM_DEPTH = `KL_N_MAX / LANES;

  wire [2*LANES*`KL_CH_W-1:0] half_rd_data;
  reg                         fill_half_reg;
  reg                         dec_half_reg;

  // read data select
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_half_reg <= 1'b0;
      dec_half_reg  <= 1'b0;
    end else begin
      if (|fe_rd_en) fill_half_reg <= fill_half;
      if (|ch_rd_en) dec_half_reg <= ch_rd_half;
    end
  end

  localparam integer HALF_W = LANES * `KL_CH_W;

  assign fe_rd_data = fill_half_reg ? half_rd_data[HALF_W+:HALF_W] : half_rd_data[0+:HALF_W];
  assign ch_rd_data = dec_half_reg ? half_rd_data[HALF_W+:HALF_W] : half_rd_data[0+:HALF_W];

  genvar half;
  genvar bank;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire owned = fill_active && (fill_half == half);

      for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
        wire dec_read = ch_rd_en[bank] && (ch_rd_half == half) && !owned;
        wire read_en = owned ? fe_rd_en[bank] : dec_read;
        wire [SYM_AW-1:0] read_addr = owned ? fe_rd_addr[bank*SYM_AW+:SYM_AW] :
            ch_rd_addr[bank*SYM_AW+:SYM_AW];

        kl_ram_1r1w #(
            .WIDTH(`KL_CH_W),
            .DEPTH(SYM_DEPTH)
        ) u_bank (
            .clk    (clk),
            .test_en(test_en),
            .rd_en  (read_en),
            .rd_addr(read_addr),
            .rd_data(half_rd_data[(half*LANES+bank)*`KL_CH_W+:`KL_CH_W]),
            .wr_en  (owned && fe_wr_en[bank]),
            .wr_addr(fe_wr_addr[bank*SYM_AW+:SYM_AW]),
            .wr_data(fe_wr_data[bank*`KL_CH_W+:`KL_CH_W])
        );
      end
    end
  endgenerate

endmodule
