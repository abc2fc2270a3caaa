`include "kl_defs.vh"

// Parity of the cyclic staircase, LANES values of z at a time
//
// Parity column j has d_j in row j and l_j in row j + 1 mod Mb, so every z is
// its own cycle of Mb equations. We write p_r = a_r + b_r p_0 with a_0 = 0,
// b_0 = 1, a_r = s_r / d_r + c_r a_(r-1), c_r = l_(r-1) / d_r and
// b_r = c_r b_(r-1), solve row 0 for p_0 = (s_0 + l_(Mb-1) a_(Mb-1)) / den
// with den = d_0 + l_(Mb-1) b_(Mb-1), and substitute back. The scalars depend
// only on the labels and are computed once. Then the rows of each word of
// partial syndromes go through the chain with one multiply per stage.
module kl_encoder_solve #(
    parameter integer LANES = 16,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    input wire                               clear,
    input wire                               run,
    input wire [             `KL_GF_M_W-1:0] field_m,
    input wire [              `KL_ROW_W-1:0] mb_last,
    input wire [$clog2(`KL_Z_MAX / LANES):0] zw_count,
    input wire [    `KL_MB_MAX*GF_M_MAX-1:0] diag_labels,
    input wire [    `KL_MB_MAX*GF_M_MAX-1:0] lower_labels,

    output wire                                           ps_rd_en,
    output wire [`KL_ROW_W+$clog2(`KL_Z_MAX / LANES)-1:0] ps_rd_addr,
    input  wire [                     LANES*GF_M_MAX-1:0] ps_rd_data,

    output wire                                 write,
    output wire [                `KL_ROW_W-1:0] write_row,
    output wire [$clog2(`KL_Z_MAX / LANES)-1:0] write_word,
    output wire [           LANES*GF_M_MAX-1:0] write_data,
    output wire                                 done
);

  `include "kl_gf.vh"

  localparam integer SYM_W = GF_M_MAX;
  localparam integer GROUP_BITS = LANES * SYM_W;
  localparam integer ZW_AW = $clog2(`KL_Z_MAX / LANES);
  localparam integer ROWS = `KL_MB_MAX;

  localparam [3:0] STEP_INV = 4'd0;
  localparam [3:0] STEP_COEF = 4'd1;
  localparam [3:0] STEP_CHAIN = 4'd2;
  localparam [3:0] STEP_DEN = 4'd3;
  localparam [3:0] STEP_DEN_INV = 4'd4;
  localparam [3:0] STEP_CLOSE = 4'd5;
  localparam [3:0] STEP_READ = 4'd6;
  localparam [3:0] STEP_SCALE = 4'd7;
  localparam [3:0] STEP_CHAIN_END = 4'd8;
  localparam [3:0] STEP_P0 = 4'd9;
  localparam [3:0] STEP_WRITE = 4'd10;

  // every lane of v times h
  function [GROUP_BITS-1:0] gf_scale(input [`KL_GF_M_W-1:0] m, input [SYM_W-1:0] h,
                                     input [GROUP_BITS-1:0] v);
    integer lane;
    begin
      gf_scale = {GROUP_BITS{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        gf_scale[lane*SYM_W+:SYM_W] = kl_gf_mul(m, h, v[lane*SYM_W+:SYM_W]);
      end
    end
  endfunction

  wire [GF_M_MAX-1:0] diag [0:ROWS-1];
  wire [GF_M_MAX-1:0] lower[0:ROWS-1];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign diag[row]  = diag_labels[row*GF_M_MAX+:GF_M_MAX];
      assign lower[row] = lower_labels[row*GF_M_MAX+:GF_M_MAX];
    end
  endgenerate

  reg [3:0] step_reg;
  reg [`KL_ROW_W-1:0] row_reg;
  reg [ZW_AW-1:0] word_reg;
  reg done_reg;

  // label scalars: 1 / d_r, c_r, b_r, 1 / den and l_(Mb-1) / den
  reg [GF_M_MAX-1:0] diag_inv_reg[0:ROWS-1];
  reg [GF_M_MAX-1:0] coef_reg[0:ROWS-1];
  reg [GF_M_MAX-1:0] chain_reg[0:ROWS-1];
  reg [GF_M_MAX-1:0] den_reg;
  reg [GF_M_MAX-1:0] den_inv_reg;
  reg [GF_M_MAX-1:0] close_reg;

  reg ps_valid_reg;
  reg [`KL_ROW_W-1:0] ps_row_reg;
  reg scaled_valid_reg;
  reg [`KL_ROW_W-1:0] scaled_row_reg;
  reg [GROUP_BITS-1:0] scaled_reg;
  reg [GROUP_BITS-1:0] first_reg;
  reg [GROUP_BITS-1:0] a_last_reg;
  wire [GROUP_BITS-1:0] a_reg[0:ROWS-1];
  reg [GROUP_BITS-1:0] p0_reg;

  wire [`KL_ROW_W-1:0] row_prev = row_reg - 1'b1;
  wire row_last = (row_reg == mb_last);
  wire word_last = ({1'b0, word_reg} == zw_count - 1'b1);
  wire [`KL_ROW_W-1:0] first_row = {{(`KL_ROW_W - 1) {1'b0}}, 1'b1};

  integer row_index;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg <= STEP_INV;
      row_reg  <= first_row;
      word_reg <= {ZW_AW{1'b0}};
      done_reg <= 1'b0;
    end else if (run && !done_reg) begin
      case (step_reg)
        STEP_INV: step_reg <= STEP_COEF;
        STEP_COEF: step_reg <= STEP_CHAIN;
        STEP_CHAIN: begin
          if (row_last) step_reg <= STEP_DEN;
          row_reg <= row_reg + 1'b1;
        end
        STEP_DEN: step_reg <= STEP_DEN_INV;
        STEP_DEN_INV: step_reg <= STEP_CLOSE;
        STEP_CLOSE: begin
          step_reg <= STEP_READ;
          row_reg  <= {`KL_ROW_W{1'b0}};
        end
        STEP_READ: begin
          row_reg <= row_last ? {`KL_ROW_W{1'b0}} : row_reg + 1'b1;
          if (row_last) step_reg <= STEP_SCALE;
        end
        STEP_SCALE: step_reg <= STEP_CHAIN_END;
        STEP_CHAIN_END: step_reg <= STEP_P0;
        STEP_P0: step_reg <= STEP_WRITE;
        default: begin
          row_reg <= row_last ? {`KL_ROW_W{1'b0}} : row_reg + 1'b1;
          if (row_last) begin
            step_reg <= STEP_READ;
            word_reg <= word_reg + 1'b1;
            if (word_last) done_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (run && !done_reg) begin
      case (step_reg)
        STEP_INV: begin
          for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
            diag_inv_reg[row_index] <= kl_gf_inv(field_m, diag[row_index]);
          end
        end
        STEP_COEF: begin
          for (row_index = 1; row_index < ROWS; row_index = row_index + 1) begin
            coef_reg[row_index] <= kl_gf_mul(field_m, diag_inv_reg[row_index], lower[row_index-1]);
          end
          coef_reg[0]  <= {GF_M_MAX{1'b0}};
          chain_reg[0] <= {{(GF_M_MAX - 1) {1'b0}}, 1'b1};
        end
        STEP_CHAIN:
        chain_reg[row_reg] <= kl_gf_mul(field_m, coef_reg[row_reg], chain_reg[row_prev]);
        STEP_DEN: den_reg <= diag[0] ^ kl_gf_mul(field_m, lower[mb_last], chain_reg[mb_last]);
        STEP_DEN_INV: den_inv_reg <= kl_gf_inv(field_m, den_reg);
        STEP_CLOSE: close_reg <= kl_gf_mul(field_m, den_inv_reg, lower[mb_last]);
        default: ;
      endcase
    end
  end

  // rows of one word: s_r / d_r (s_0 / den for row 0), then the chain
  assign ps_rd_en   = run && !done_reg && (step_reg == STEP_READ);
  assign ps_rd_addr = {row_reg, word_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      ps_valid_reg <= 1'b0;
      scaled_valid_reg <= 1'b0;
    end else begin
      ps_valid_reg <= ps_rd_en;
      scaled_valid_reg <= ps_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ps_rd_en) ps_row_reg <= row_reg;
  end

  wire ps_first = (ps_row_reg == {`KL_ROW_W{1'b0}});

  always @(posedge clk) begin
    if (ps_valid_reg) begin
      scaled_row_reg <= ps_row_reg;
      scaled_reg <= gf_scale(
          field_m, ps_first ? den_inv_reg : diag_inv_reg[ps_row_reg], ps_rd_data
      );
    end
  end

  wire [GROUP_BITS-1:0] a_next = scaled_reg ^ gf_scale(
      field_m, coef_reg[scaled_row_reg], a_last_reg
  );

  always @(posedge clk) begin
    if (scaled_valid_reg) begin
      if (scaled_row_reg == {`KL_ROW_W{1'b0}}) begin
        first_reg  <= scaled_reg;
        a_last_reg <= {GROUP_BITS{1'b0}};
      end else begin
        a_last_reg <= a_next;
      end
    end
  end

  // a_r rows, each behind its own gate, with row 0 held at 0
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_a_row
      localparam [`KL_ROW_W-1:0] ROW_ID = row;
      reg [GROUP_BITS-1:0] a_row_reg;
      wire a_row_clk;

      kl_clock_gate u_gate (
          .clk    (clk),
          .en     (scaled_valid_reg && scaled_row_reg == ROW_ID),
          .test_en(test_en),
          .gclk   (a_row_clk)
      );

      always @(posedge a_row_clk) begin
        a_row_reg <= (row == 0) ? {GROUP_BITS{1'b0}} : a_next;
      end

      assign a_reg[row] = a_row_reg;
    end
  endgenerate

  // p_0 = s_0 / den + (l_(Mb-1) / den) a_(Mb-1), then p_r = a_r + b_r p_0
  always @(posedge clk) begin
    if (run && step_reg == STEP_P0) begin
      p0_reg <= first_reg ^ gf_scale(field_m, close_reg, a_last_reg);
    end
  end

  assign write = run && !done_reg && (step_reg == STEP_WRITE);
  assign write_row = row_reg;
  assign write_word = word_reg;
  assign write_data = a_reg[row_reg] ^ gf_scale(field_m, chain_reg[row_reg], p0_reg);
  assign done = done_reg;

endmodule
