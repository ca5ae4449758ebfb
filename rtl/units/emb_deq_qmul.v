// Dequantization multiply of a decoded scale by an unsigned 8-bit code.
module emb_deq_qmul (
    clk,
    en,
    scale,
    q,
    prod
);

  `include "emb_defs.vh"

  // The result equals emb_fp32_mul of the scale and the FP32 value of q. Only
  // the multiplier is narrower, so both round the same exact product.
  localparam FIELDS_W = 41;
  localparam EXP_W = 8;
  localparam MANT_W = 24;
  localparam CODE_W = 8;
  localparam PROD_W = MANT_W + CODE_W;
  localparam SHIFT_W = 3;
  localparam LZ_W = 5;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;

  input wire clk;
  input wire en;
  input wire [FIELDS_W-1:0] scale;  // from emb_deq_scale
  input wire [CODE_W-1:0] q;
  output wire [31:0] prod;

  // STAGE 1: PRODUCT AND SHIFT AMOUNT
  wire scale_sign;
  wire scale_nan;
  wire scale_inf;
  wire scale_zero;
  wire [LZ_W-1:0] scale_lz;
  wire [EXP_W-1:0] scale_exp;
  wire [MANT_W-1:0] scale_mant;
  assign {scale_sign, scale_nan, scale_inf, scale_zero, scale_lz, scale_exp, scale_mant} = scale;

  wire q_zero = ~(|q);
  wire [PROD_W-1:0] product = scale_mant * q;

  // The leading one of the product is at bit 30 - lz or 31 - lz, lz being the
  // leading zeros of both factors. A code of at least one never makes the
  // result smaller than the scale, so the subnormal limit never applies and
  // the shift is 7 - lz, or none when that is negative.
  reg [3:0] q_lz;
  integer i;
  always @(*) begin
    q_lz = 4'd8;
    for (i = 0; i < CODE_W; i = i + 1) begin
      if (q[i]) q_lz = 4'd7 - i[3:0];
    end
  end

  wire [LZ_W:0] lz_sum = {1'b0, scale_lz} + {2'b00, q_lz};
  wire [SHIFT_W-1:0] shift_amount = (lz_sum > 6'd7) ? 3'd0 : 3'd7 - lz_sum[SHIFT_W-1:0];

  reg [PROD_W-1:0] qml_prod_s1;
  reg [SHIFT_W-1:0] qml_shift_s1;
  reg [EXP_W:0] qml_exp_s1;
  reg qml_sign_s1;
  reg qml_nan_s1;
  reg qml_inf_s1;
  reg qml_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      qml_prod_s1  <= product;
      qml_shift_s1 <= shift_amount;
      qml_exp_s1   <= {1'b0, scale_exp} + {6'd0, shift_amount};
      qml_sign_s1  <= scale_sign;
      qml_nan_s1   <= scale_nan | (scale_inf & q_zero);
      qml_inf_s1   <= scale_inf;
      qml_zero_s1  <= scale_zero | q_zero;
    end
  end

  // STAGE 2: NORMALIZE AND ROUND
  wire [PROD_W+1:0] product_ext = {qml_prod_s1, 2'b00};
  wire [PROD_W+1:0] shifted = product_ext >> qml_shift_s1;
  wire [PROD_W+1:0] lost_mask = ~({(PROD_W + 2) {1'b1}} << qml_shift_s1);
  wire lost = |(product_ext & lost_mask);

  wire carry = shifted[MANT_W+2];
  wire [MANT_W-1:0] mant = carry ? shifted[MANT_W+2:3] : shifted[MANT_W+1:2];
  wire guard = carry ? shifted[2] : shifted[1];
  wire sticky = (carry & shifted[1]) | shifted[0] | lost;
  wire [EXP_W:0] exp_out = qml_exp_s1 + {8'd0, carry};

  wire round_up = guard & (sticky | mant[0]);
  wire [EXP_W-1:0] exp_field = mant[MANT_W-1] ? exp_out[EXP_W-1:0] : 8'd0;
  wire [30:0] rounded = {exp_field, mant[MANT_W-2:0]} + {30'd0, round_up};
  wire overflow = mant[MANT_W-1] & (exp_out > 9'd254);

  reg [31:0] qml_prod_s2;

  always @(posedge clk) begin
    if (en) begin
      if (qml_nan_s1) qml_prod_s2 <= FP32_QNAN;
      else if (qml_inf_s1 | overflow) qml_prod_s2 <= {qml_sign_s1, EXP_MAX, 23'd0};
      else if (qml_zero_s1) qml_prod_s2 <= {qml_sign_s1, 31'd0};
      else qml_prod_s2 <= {qml_sign_s1, rounded};
    end
  end

  assign prod = qml_prod_s2;

endmodule
