// FP32 multiplier with two pipeline stages. With B_REG set, b is taken one
// cycle before a, into a register of the instance's own: an operand that
// reaches many lanes then drives one flop in each, not their partial products.
module emb_fp32_mul #(
    parameter B_REG = 0
) (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] prod
);

  `include "emb_defs.vh"

  localparam EXP_W = 8;
  localparam MANT_W = 24;
  localparam HALF_W = 12;
  localparam PART_W = MANT_W + HALF_W;
  localparam PROD_W = 2 * MANT_W;
  localparam SHIFT_W = 6;
  localparam SEXP_W = 11;  // signed exponent arithmetic
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;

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

  function [31:0] reverse24;
    input [MANT_W-1:0] x;
    integer i;
    begin
      reverse24 = {32{1'b1}};
      for (i = 0; i < MANT_W; i = i + 1) reverse24[31-i] = x[i];
    end
  endfunction

  // STAGE 0: B OPERAND
  wire [31:0] b_s0;

  generate
    if (B_REG != 0) begin : g_b_reg
      reg [31:0] b_q;
      always @(posedge clk) begin
        if (en) b_q <= b;
      end
      assign b_s0 = b_q;
    end else begin : g_b_wire
      assign b_s0 = b;
    end
  endgenerate

  // STAGE 1: PARTIAL PRODUCTS AND SHIFT AMOUNT
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [EXP_W-1:0] b_exp = b_s0[30:23];
  wire a_nan = (&a_exp) & (|a[22:0]);
  wire b_nan = (&b_exp) & (|b_s0[22:0]);
  wire a_inf = (&a_exp) & ~(|a[22:0]);
  wire b_inf = (&b_exp) & ~(|b_s0[22:0]);
  wire a_zero = ~(|a[30:0]);
  wire b_zero = ~(|b_s0[30:0]);

  wire [MANT_W-1:0] a_mant = {|a_exp, a[22:0]};
  wire [MANT_W-1:0] b_mant = {|b_exp, b_s0[22:0]};
  wire [EXP_W-1:0] a_exp_eff = (a_exp == 8'd0) ? 8'd1 : a_exp;
  wire [EXP_W-1:0] b_exp_eff = (b_exp == 8'd0) ? 8'd1 : b_exp;

  wire [PART_W-1:0] part_lo = a_mant * b_mant[HALF_W-1:0];
  wire [PART_W-1:0] part_hi = a_mant * b_mant[MANT_W-1:HALF_W];

  // The product of the raw mantissas has its leading one at bit 46 - lz or
  // 47 - lz. Shift right by the larger of the normal and the subnormal
  // amount, and let stage 2 take one more bit when bit 47 - lz is set.
  wire [5:0] a_lz = lzc32({a_mant, 8'hFF});
  wire [5:0] b_lz = lzc32({b_mant, 8'hFF});
  wire signed [SEXP_W-1:0] exp_sum = $signed({3'b000, a_exp_eff}) + $signed({3'b000, b_exp_eff});
  wire signed [SEXP_W-1:0] shift_normal = 11'sd23 - $signed({5'd0, a_lz}) - $signed({5'd0, b_lz});
  wire signed [SEXP_W-1:0] shift_subnormal = 11'sd151 - exp_sum;
  wire signed [SEXP_W-1:0] shift_max = (shift_normal > shift_subnormal) ? shift_normal : shift_subnormal;
  wire [SHIFT_W-1:0] shift_amount = (shift_max < 0) ? 6'd0 :
      (shift_max > 11'sd63) ? 6'd63 : shift_max[SHIFT_W-1:0];
  wire signed [SEXP_W-1:0] exp_base = exp_sum - 11'sd150 + $signed({5'd0, shift_amount});

  // The product has exactly as many trailing zeros as both mantissas
  // together, which gives the bits lost by the shift without waiting for the
  // final add of stage 2.
  wire [5:0] a_tz = lzc32(reverse24(a_mant));
  wire [5:0] b_tz = lzc32(reverse24(b_mant));
  wire [6:0] product_tz = {1'b0, a_tz} + {1'b0, b_tz} + 7'd2;
  wire lost = product_tz < {1'b0, shift_amount};

  reg [PART_W-1:0] mul_lo_s1;
  reg [PART_W-1:0] mul_hi_s1;
  reg [SHIFT_W-1:0] mul_shift_s1;
  reg signed [SEXP_W-1:0] mul_exp_s1;
  reg mul_lost_s1;
  reg mul_sign_s1;
  reg mul_nan_s1;
  reg mul_inf_s1;
  reg mul_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      mul_lo_s1    <= part_lo;
      mul_hi_s1    <= part_hi;
      mul_shift_s1 <= shift_amount;
      mul_exp_s1   <= exp_base;
      mul_lost_s1  <= lost;
      mul_sign_s1  <= a[31] ^ b_s0[31];
      mul_nan_s1   <= a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      mul_inf_s1   <= a_inf | b_inf;
      mul_zero_s1  <= a_zero | b_zero;
    end
  end

  // STAGE 2: FINAL ADD, NORMALIZE AND ROUND
  wire [PROD_W-1:0] product = {mul_hi_s1, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, mul_lo_s1};
  wire [PROD_W+1:0] product_ext = {product, 2'b00};
  wire [PROD_W+1:0] shifted = product_ext >> mul_shift_s1;

  wire carry = shifted[MANT_W+2];
  wire [MANT_W-1:0] mant = carry ? shifted[MANT_W+2:3] : shifted[MANT_W+1:2];
  wire guard = carry ? shifted[2] : shifted[1];
  wire sticky = (carry & shifted[1]) | shifted[0] | mul_lost_s1;
  wire signed [SEXP_W-1:0] exp_out = carry ? mul_exp_s1 + 11'sd1 : mul_exp_s1;

  wire round_up = guard & (sticky | mant[0]);
  wire [EXP_W-1:0] exp_field = mant[MANT_W-1] ? exp_out[EXP_W-1:0] : 8'd0;
  wire [30:0] rounded = {exp_field, mant[MANT_W-2:0]} + {30'd0, round_up};
  wire overflow = mant[MANT_W-1] & (exp_out > 11'sd254);

  reg [31:0] mul_prod_s2;

  always @(posedge clk) begin
    if (en) begin
      if (mul_nan_s1) mul_prod_s2 <= FP32_QNAN;
      else if (mul_inf_s1 | overflow) mul_prod_s2 <= {mul_sign_s1, EXP_MAX, 23'd0};
      else if (mul_zero_s1) mul_prod_s2 <= {mul_sign_s1, 31'd0};
      else mul_prod_s2 <= {mul_sign_s1, rounded};
    end
  end

  assign prod = mul_prod_s2;

endmodule
