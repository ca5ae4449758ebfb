// Field decode of a dequantization scale for emb_deq_qmul.
module emb_deq_scale (
    scale,
    fields
);

  `include "emb_defs.vh"

  localparam FIELDS_W = 41;  // sign, NaN, infinity, zero, leading zeros, exponent, mantissa

  input wire [31:0] scale;
  output wire [FIELDS_W-1:0] fields;

  function [5:0] lzc32;
    input [31:0] x;
    reg [15:0] y16;
    reg [ 7:0] y8;
    reg [ 3:0] y4;
    reg [ 1:0] y2;
    reg z16, z8, z4, z2, z1;
    begin
      z16   = ~|x[31:16];
      y16   = z16 ? x[15:0] : x[31:16];
      z8    = ~|y16[15:8];
      y8    = z8 ? y16[7:0] : y16[15:8];
      z4    = ~|y8[7:4];
      y4    = z4 ? y8[3:0] : y8[7:4];
      z2    = ~|y4[3:2];
      y2    = z2 ? y4[1:0] : y4[3:2];
      z1    = ~y2[1];
      lzc32 = (z16 & z8 & z4 & z2 & ~|y2) ? 6'd32 : {1'b0, z16, z8, z4, z2, z1};
    end
  endfunction

  wire [7:0] exp = scale[30:23];
  wire [23:0] mant = {|exp, scale[22:0]};
  wire [7:0] exp_eff = (exp == 8'd0) ? 8'd1 : exp;
  wire nan = (&exp) & (|scale[22:0]);
  wire infinite = (&exp) & ~(|scale[22:0]);
  wire zero = ~(|scale[30:0]);

  // The padding ones cap the count at 24 for a zero mantissa.
  /* verilator lint_off UNUSEDSIGNAL */  // the count never reaches 32
  wire [5:0] mant_lz = lzc32({mant, 8'hFF});
  /* verilator lint_on UNUSEDSIGNAL */

  assign fields = {scale[31], nan, infinite, zero, mant_lz[4:0], exp_eff, mant};

endmodule
