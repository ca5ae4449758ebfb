// FP16 to FP32 conversion, exact.
module emb_fp16_to_fp32 (
    input  wire [15:0] in,
    output reg  [31:0] out
);

  `include "emb_defs.vh"

  wire sign = in[15];
  wire [4:0] exp = in[14:10];
  wire [9:0] frac = in[9:0];

  // SUBNORMAL NORMALIZATION
  reg [3:0] frac_lz;
  integer i;
  always @(*) begin
    frac_lz = 4'd0;
    for (i = 0; i < 10; i = i + 1) begin
      if (frac[i]) frac_lz = 4'd9 - i[3:0];
    end
  end

  wire [9:0] frac_norm = frac << (frac_lz + 4'd1);
  wire [7:0] exp_sub = 8'd112 - {4'd0, frac_lz};

  always @(*) begin
    if (&exp) out = (|frac) ? FP32_QNAN : {sign, 8'hFF, 23'd0};
    else if (exp != 5'd0) out = {sign, {3'b000, exp} + 8'd112, frac, 13'd0};
    else if (frac != 10'd0) out = {sign, exp_sub, frac_norm, 13'd0};
    else out = {sign, 31'd0};
  end

endmodule
