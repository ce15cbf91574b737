// GF(2^8) multiply, field polynomial 0x11D

function [7:0] cd_fec_mul;
  input [7:0] a;
  input [7:0] b;
  reg [7:0] product;
  reg [7:0] shifted;
  integer bit_idx;
  begin
    product = 8'd0;
    shifted = a;
    for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
      if (b[bit_idx]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1D : 8'd0);
    end
    cd_fec_mul = product;
  end
endfunction
