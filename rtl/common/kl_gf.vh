// GF(2^m) arithmetic for m = 2, 3 and 4, polynomial basis
//
// Include inside a module body. Argument and local names start with gf_ so they
// hide no signal of the module. The primitive polynomials are x^2 + x + 1,
// x^3 + x + 1 and x^4 + x + 1. Operand bits at m and above are ignored, and an
// m outside 2 to 4 gives 0.

function [3:0] kl_gf_mul(input [2:0] gf_m, input [3:0] gf_a, input [3:0] gf_b);
  reg [3:0] gf_mask;
  reg [6:0] gf_product;
  reg [6:0] gf_reduced_2;
  reg [6:0] gf_reduced_3;
  reg [6:0] gf_reduced_4;
  integer gf_index;
  begin
    case (gf_m)
      3'd2: gf_mask = 4'b0011;
      3'd3: gf_mask = 4'b0111;
      3'd4: gf_mask = 4'b1111;
      default: gf_mask = 4'b0000;
    endcase

    // carry-less product
    gf_product = 7'd0;
    for (gf_index = 0; gf_index < 4; gf_index = gf_index + 1) begin
      if (gf_b[gf_index] && gf_mask[gf_index])
        gf_product = gf_product ^ ({3'd0, gf_a & gf_mask} << gf_index);
    end

    // reduction by each polynomial
    gf_reduced_2 = gf_product;
    gf_reduced_3 = gf_product;
    gf_reduced_4 = gf_product;
    for (gf_index = 6; gf_index >= 2; gf_index = gf_index - 1) begin
      if (gf_reduced_2[gf_index]) gf_reduced_2 = gf_reduced_2 ^ (7'b0000111 << (gf_index - 2));
    end
    for (gf_index = 6; gf_index >= 3; gf_index = gf_index - 1) begin
      if (gf_reduced_3[gf_index]) gf_reduced_3 = gf_reduced_3 ^ (7'b0001011 << (gf_index - 3));
    end
    for (gf_index = 6; gf_index >= 4; gf_index = gf_index - 1) begin
      if (gf_reduced_4[gf_index]) gf_reduced_4 = gf_reduced_4 ^ (7'b0010011 << (gf_index - 4));
    end

    case (gf_m)
      3'd2: kl_gf_mul = gf_reduced_2[3:0];
      3'd3: kl_gf_mul = gf_reduced_3[3:0];
      3'd4: kl_gf_mul = gf_reduced_4[3:0];
      default: kl_gf_mul = 4'd0;
    endcase
  end
endfunction

// Inverse, with 0 for 0
function [3:0] kl_gf_inv(input [2:0] gf_m, input [3:0] gf_a);
  reg [3:0] gf_mask;
  begin
    case (gf_m)
      3'd2: gf_mask = 4'b0011;
      3'd3: gf_mask = 4'b0111;
      3'd4: gf_mask = 4'b1111;
      default: gf_mask = 4'b0000;
    endcase

    case ({gf_m, gf_a & gf_mask})
      {3'd2, 4'd1}: kl_gf_inv = 4'd1;
      {3'd2, 4'd2}: kl_gf_inv = 4'd3;
      {3'd2, 4'd3}: kl_gf_inv = 4'd2;
      {3'd3, 4'd1}: kl_gf_inv = 4'd1;
      {3'd3, 4'd2}: kl_gf_inv = 4'd5;
      {3'd3, 4'd3}: kl_gf_inv = 4'd6;
      {3'd3, 4'd4}: kl_gf_inv = 4'd7;
      {3'd3, 4'd5}: kl_gf_inv = 4'd2;
      {3'd3, 4'd6}: kl_gf_inv = 4'd3;
      {3'd3, 4'd7}: kl_gf_inv = 4'd4;
      {3'd4, 4'd1}: kl_gf_inv = 4'd1;
      {3'd4, 4'd2}: kl_gf_inv = 4'd9;
      {3'd4, 4'd3}: kl_gf_inv = 4'd14;
      {3'd4, 4'd4}: kl_gf_inv = 4'd13;
      {3'd4, 4'd5}: kl_gf_inv = 4'd11;
      {3'd4, 4'd6}: kl_gf_inv = 4'd7;
      {3'd4, 4'd7}: kl_gf_inv = 4'd6;
      {3'd4, 4'd8}: kl_gf_inv = 4'd15;
      {3'd4, 4'd9}: kl_gf_inv = 4'd2;
      {3'd4, 4'd10}: kl_gf_inv = 4'd12;
      {3'd4, 4'd11}: kl_gf_inv = 4'd5;
      {3'd4, 4'd12}: kl_gf_inv = 4'd10;
      {3'd4, 4'd13}: kl_gf_inv = 4'd4;
      {3'd4, 4'd14}: kl_gf_inv = 4'd3;
      {3'd4, 4'd15}: kl_gf_inv = 4'd8;
      default: kl_gf_inv = 4'd0;
    endcase
  end
endfunction
