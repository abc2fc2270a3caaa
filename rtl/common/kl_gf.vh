// GF(2^m) arithmetic for m = 2 to GF_M_MAX, included in a module body

localparam [2:0] KL_GF_M_LIMIT = GF_M_MAX[2:0];

// primitive polynomials, bit b the coefficient of x^b
localparam integer KL_GF_POLY_2 = 'b111;
localparam integer KL_GF_POLY_3 = 'b1011;
localparam integer KL_GF_POLY_4 = 'b10011;
localparam integer KL_GF_POLY_5 = 'b100101;
localparam integer KL_GF_POLY_6 = 'b1000011;

// Product: one carry-less product, a fixed reduction per field and a mux by
// m. The reductions of fields above GF_M_MAX are never selected, so synthesis
// removes them and a build with GF_M_MAX = 4 keeps its 4-bit multiplier.
// Operand bits at m and above are ignored, and an m outside 2 to GF_M_MAX
// gives 0.
function [GF_M_MAX-1:0] kl_gf_mul(input [2:0] gf_degree, input [GF_M_MAX-1:0] gf_a,
                                  input [GF_M_MAX-1:0] gf_b);
  reg [GF_M_MAX-1:0] gf_mask;
  reg [2*GF_M_MAX-2:0] gf_product;
  reg [2*GF_M_MAX-2:0] gf_reduced_2;
  reg [2*GF_M_MAX-2:0] gf_reduced_3;
  reg [2*GF_M_MAX-2:0] gf_reduced_4;
  reg [2*GF_M_MAX-2:0] gf_reduced_5;
  reg [2*GF_M_MAX-2:0] gf_reduced_6;
  integer gf_index;
  begin
    if (gf_degree >= 3'd2 && gf_degree <= KL_GF_M_LIMIT) gf_mask = ~({GF_M_MAX{1'b1}} << gf_degree);
    else gf_mask = {GF_M_MAX{1'b0}};

    // carry-less product
    gf_product = {(2 * GF_M_MAX - 1) {1'b0}};
    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin
      if (gf_b[gf_index] && gf_mask[gf_index])
        gf_product = gf_product ^ ({{(GF_M_MAX - 1) {1'b0}}, gf_a & gf_mask} << gf_index);
    end

    // reduction by each polynomial
    gf_reduced_2 = gf_product;
    gf_reduced_3 = gf_product;
    gf_reduced_4 = gf_product;
    gf_reduced_5 = gf_product;
    gf_reduced_6 = gf_product;
    for (gf_index = 2 * GF_M_MAX - 2; gf_index >= 2; gf_index = gf_index - 1) begin
      if (gf_reduced_2[gf_index])
        gf_reduced_2 = gf_reduced_2 ^ (KL_GF_POLY_2[2*GF_M_MAX-2:0] << (gf_index - 2));
    end
    for (gf_index = 2 * GF_M_MAX - 2; gf_index >= 3; gf_index = gf_index - 1) begin
      if (gf_reduced_3[gf_index])
        gf_reduced_3 = gf_reduced_3 ^ (KL_GF_POLY_3[2*GF_M_MAX-2:0] << (gf_index - 3));
    end
    for (gf_index = 2 * GF_M_MAX - 2; gf_index >= 4; gf_index = gf_index - 1) begin
      if (gf_reduced_4[gf_index])
        gf_reduced_4 = gf_reduced_4 ^ (KL_GF_POLY_4[2*GF_M_MAX-2:0] << (gf_index - 4));
    end
    for (gf_index = 2 * GF_M_MAX - 2; gf_index >= 5; gf_index = gf_index - 1) begin
      if (gf_reduced_5[gf_index])
        gf_reduced_5 = gf_reduced_5 ^ (KL_GF_POLY_5[2*GF_M_MAX-2:0] << (gf_index - 5));
    end
    for (gf_index = 2 * GF_M_MAX - 2; gf_index >= 6; gf_index = gf_index - 1) begin
      if (gf_reduced_6[gf_index])
        gf_reduced_6 = gf_reduced_6 ^ (KL_GF_POLY_6[2*GF_M_MAX-2:0] << (gf_index - 6));
    end

    case (gf_degree)
      3'd2: kl_gf_mul = gf_reduced_2[GF_M_MAX-1:0];
      3'd3: kl_gf_mul = gf_reduced_3[GF_M_MAX-1:0];
      3'd4: kl_gf_mul = gf_reduced_4[GF_M_MAX-1:0];
      3'd5: kl_gf_mul = (GF_M_MAX >= 5) ? gf_reduced_5[GF_M_MAX-1:0] : {GF_M_MAX{1'b0}};
      3'd6: kl_gf_mul = (GF_M_MAX >= 6) ? gf_reduced_6[GF_M_MAX-1:0] : {GF_M_MAX{1'b0}};
      default: kl_gf_mul = {GF_M_MAX{1'b0}};
    endcase
  end
endfunction

// Multiplication matrix of gf_a, for a constant factor that is known a cycle
// ahead of the other operand. Column j holds gf_a times x^j, already reduced,
// so the product needs no field decode and no reduction. Columns at m and
// above are 0, and so is the whole matrix for an m outside 2 to GF_M_MAX.
function [GF_M_MAX*GF_M_MAX-1:0] kl_gf_mul_matrix(input [2:0] gf_degree, input [GF_M_MAX-1:0] gf_a);
  reg [GF_M_MAX-1:0] gf_power;
  integer gf_column;
  begin
    for (gf_column = 0; gf_column < GF_M_MAX; gf_column = gf_column + 1) begin
      gf_power = {GF_M_MAX{1'b0}};
      gf_power[gf_column] = 1'b1;
      kl_gf_mul_matrix[gf_column*GF_M_MAX+:GF_M_MAX] = kl_gf_mul(gf_degree, gf_a, gf_power);
    end
  end
endfunction

// Product by a kl_gf_mul_matrix matrix, an AND and XOR of its columns
function [GF_M_MAX-1:0] kl_gf_matrix_product(input [GF_M_MAX*GF_M_MAX-1:0] gf_matrix,
                                             input [GF_M_MAX-1:0] gf_b);
  integer gf_column;
  begin
    kl_gf_matrix_product = {GF_M_MAX{1'b0}};
    for (gf_column = 0; gf_column < GF_M_MAX; gf_column = gf_column + 1) begin
      if (gf_b[gf_column])
        kl_gf_matrix_product = kl_gf_matrix_product ^ gf_matrix[gf_column*GF_M_MAX+:GF_M_MAX];
    end
  end
endfunction

// Inverse, with 0 for 0, a constant table per field
// begin of the generated inverse tables
// Written by kl_gf_inv.py from the polynomials above. Edit the script, not
// these lines. Fields above GF_M_MAX give 0.
function [GF_M_MAX-1:0] kl_gf_inv(input [2:0] gf_degree, input [GF_M_MAX-1:0] gf_a);
  reg [5:0] gf_wide;
  reg [5:0] gf_inverse;
  integer gf_index;
  begin
    gf_wide = 6'd0;
    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin
      gf_wide[gf_index] = gf_a[gf_index];
    end
    gf_inverse = 6'd0;
    case (gf_degree)
      3'd2: begin
        case (gf_wide[1:0])
          2'd1: gf_inverse = 6'd1;
          2'd2: gf_inverse = 6'd3;
          2'd3: gf_inverse = 6'd2;
          default: gf_inverse = 6'd0;
        endcase
      end
      3'd3: begin
        case (gf_wide[2:0])
          3'd1: gf_inverse = 6'd1;
          3'd2: gf_inverse = 6'd5;
          3'd3: gf_inverse = 6'd6;
          3'd4: gf_inverse = 6'd7;
          3'd5: gf_inverse = 6'd2;
          3'd6: gf_inverse = 6'd3;
          3'd7: gf_inverse = 6'd4;
          default: gf_inverse = 6'd0;
        endcase
      end
      3'd4: begin
        case (gf_wide[3:0])
          4'd1: gf_inverse = 6'd1;
          4'd2: gf_inverse = 6'd9;
          4'd3: gf_inverse = 6'd14;
          4'd4: gf_inverse = 6'd13;
          4'd5: gf_inverse = 6'd11;
          4'd6: gf_inverse = 6'd7;
          4'd7: gf_inverse = 6'd6;
          4'd8: gf_inverse = 6'd15;
          4'd9: gf_inverse = 6'd2;
          4'd10: gf_inverse = 6'd12;
          4'd11: gf_inverse = 6'd5;
          4'd12: gf_inverse = 6'd10;
          4'd13: gf_inverse = 6'd4;
          4'd14: gf_inverse = 6'd3;
          4'd15: gf_inverse = 6'd8;
          default: gf_inverse = 6'd0;
        endcase
      end
      3'd5: begin
        if (GF_M_MAX >= 5)
          case (gf_wide[4:0])
            5'd1: gf_inverse = 6'd1;
            5'd2: gf_inverse = 6'd18;
            5'd3: gf_inverse = 6'd28;
            5'd4: gf_inverse = 6'd9;
            5'd5: gf_inverse = 6'd23;
            5'd6: gf_inverse = 6'd14;
            5'd7: gf_inverse = 6'd12;
            5'd8: gf_inverse = 6'd22;
            5'd9: gf_inverse = 6'd4;
            5'd10: gf_inverse = 6'd25;
            5'd11: gf_inverse = 6'd16;
            5'd12: gf_inverse = 6'd7;
            5'd13: gf_inverse = 6'd15;
            5'd14: gf_inverse = 6'd6;
            5'd15: gf_inverse = 6'd13;
            5'd16: gf_inverse = 6'd11;
            5'd17: gf_inverse = 6'd24;
            5'd18: gf_inverse = 6'd2;
            5'd19: gf_inverse = 6'd29;
            5'd20: gf_inverse = 6'd30;
            5'd21: gf_inverse = 6'd26;
            5'd22: gf_inverse = 6'd8;
            5'd23: gf_inverse = 6'd5;
            5'd24: gf_inverse = 6'd17;
            5'd25: gf_inverse = 6'd10;
            5'd26: gf_inverse = 6'd21;
            5'd27: gf_inverse = 6'd31;
            5'd28: gf_inverse = 6'd3;
            5'd29: gf_inverse = 6'd19;
            5'd30: gf_inverse = 6'd20;
            5'd31: gf_inverse = 6'd27;
            default: gf_inverse = 6'd0;
          endcase
      end
      3'd6: begin
        if (GF_M_MAX >= 6)
          case (gf_wide[5:0])
            6'd1: gf_inverse = 6'd1;
            6'd2: gf_inverse = 6'd33;
            6'd3: gf_inverse = 6'd62;
            6'd4: gf_inverse = 6'd49;
            6'd5: gf_inverse = 6'd43;
            6'd6: gf_inverse = 6'd31;
            6'd7: gf_inverse = 6'd44;
            6'd8: gf_inverse = 6'd57;
            6'd9: gf_inverse = 6'd37;
            6'd10: gf_inverse = 6'd52;
            6'd11: gf_inverse = 6'd28;
            6'd12: gf_inverse = 6'd46;
            6'd13: gf_inverse = 6'd40;
            6'd14: gf_inverse = 6'd22;
            6'd15: gf_inverse = 6'd25;
            6'd16: gf_inverse = 6'd61;
            6'd17: gf_inverse = 6'd54;
            6'd18: gf_inverse = 6'd51;
            6'd19: gf_inverse = 6'd39;
            6'd20: gf_inverse = 6'd26;
            6'd21: gf_inverse = 6'd35;
            6'd22: gf_inverse = 6'd14;
            6'd23: gf_inverse = 6'd24;
            6'd24: gf_inverse = 6'd23;
            6'd25: gf_inverse = 6'd15;
            6'd26: gf_inverse = 6'd20;
            6'd27: gf_inverse = 6'd34;
            6'd28: gf_inverse = 6'd11;
            6'd29: gf_inverse = 6'd53;
            6'd30: gf_inverse = 6'd45;
            6'd31: gf_inverse = 6'd6;
            6'd32: gf_inverse = 6'd63;
            6'd33: gf_inverse = 6'd2;
            6'd34: gf_inverse = 6'd27;
            6'd35: gf_inverse = 6'd21;
            6'd36: gf_inverse = 6'd56;
            6'd37: gf_inverse = 6'd9;
            6'd38: gf_inverse = 6'd50;
            6'd39: gf_inverse = 6'd19;
            6'd40: gf_inverse = 6'd13;
            6'd41: gf_inverse = 6'd47;
            6'd42: gf_inverse = 6'd48;
            6'd43: gf_inverse = 6'd5;
            6'd44: gf_inverse = 6'd7;
            6'd45: gf_inverse = 6'd30;
            6'd46: gf_inverse = 6'd12;
            6'd47: gf_inverse = 6'd41;
            6'd48: gf_inverse = 6'd42;
            6'd49: gf_inverse = 6'd4;
            6'd50: gf_inverse = 6'd38;
            6'd51: gf_inverse = 6'd18;
            6'd52: gf_inverse = 6'd10;
            6'd53: gf_inverse = 6'd29;
            6'd54: gf_inverse = 6'd17;
            6'd55: gf_inverse = 6'd60;
            6'd56: gf_inverse = 6'd36;
            6'd57: gf_inverse = 6'd8;
            6'd58: gf_inverse = 6'd59;
            6'd59: gf_inverse = 6'd58;
            6'd60: gf_inverse = 6'd55;
            6'd61: gf_inverse = 6'd16;
            6'd62: gf_inverse = 6'd3;
            6'd63: gf_inverse = 6'd32;
            default: gf_inverse = 6'd0;
          endcase
      end
      default: gf_inverse = 6'd0;
    endcase
    kl_gf_inv = {GF_M_MAX{1'b0}};
    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin
      kl_gf_inv[gf_index] = gf_inverse[gf_index];
    end
  end
endfunction
// end of the generated inverse tables
