// FP32 reciprocal square root, table seed and one Newton step in residual form.
module emb_fp32_rsqrt (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] x,
    output wire [31:0] y
);

  `include "emb_defs.vh"

  /* verilator lint_off UNUSEDPARAM */  // stated for the users of the module
  localparam RSQRT_LATENCY = 17;
  /* verilator lint_on UNUSEDPARAM */
  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [31:0] FP32_TWO_POW_24 = 32'h4B80_0000;
  localparam [31:0] FP32_TWO_POW_12 = 32'h4580_0000;
  localparam [31:0] FP32_INF = 32'h7F80_0000;
  localparam FLAG_DELAY = 17;  // special case flags to the output
  localparam SUB_DELAY = 15;  // subnormal flag to the output scale
  localparam HALF_DELAY = 7;  // y0 / 2 to the residual product
  localparam SEED_DELAY = 9;  // y0 to the final add

  // SPECIAL CASES
  wire x_nan = (&x[30:23]) && (|x[22:0]);
  wire x_inf = (&x[30:23]) && !(|x[22:0]);
  wire x_zero = !(|x[30:0]);
  wire x_sub = !(|x[30:23]) && (|x[22:0]);
  wire x_special = x_nan || x_zero || x[31] || x_inf;
  wire [31:0] x_special_value = x_nan ? FP32_QNAN : x_zero ? (FP32_INF | {x[31], 31'd0})
      : x[31] ? FP32_QNAN : 32'd0;

  // Subnormals are scaled by 2^24 first, other values pass a multiply by one,
  // so every input takes the same path.
  wire [31:0] rsq_norm_s2;

  emb_fp32_mul u_scale_in (
      .clk (clk),
      .en  (en),
      .a   (x),
      .b   (x_sub ? FP32_TWO_POW_24 : FP32_ONE),
      .prod(rsq_norm_s2)
  );

  // SEED
  wire [22:0] seed_fraction;
  wire [ 7:0] norm_exp = rsq_norm_s2[30:23];
  wire        norm_parity = !norm_exp[0];  // parity of the unbiased exponent
  /* verilator lint_off UNUSEDSIGNAL */
  // The even exponent has bit 0 clear, and the seed exponent stays within 8 bits.
  wire [ 8:0] norm_even = {1'b0, norm_exp} - 9'd127 - {8'd0, norm_parity};
  wire [ 8:0] norm_half = {norm_even[8], norm_even[8:1]};
  wire [ 8:0] seed_exp = 9'd126 - norm_half;
  /* verilator lint_on UNUSEDSIGNAL */

  emb_fp32_rsqrt_seed u_seed (
      .index   ({norm_parity, rsq_norm_s2[22:12]}),
      .fraction(seed_fraction)
  );

  reg [31:0] rsq_x_s3;
  reg [31:0] rsq_y0_s3;

  always @(posedge clk) begin
    if (en) begin
      rsq_x_s3  <= rsq_norm_s2;
      rsq_y0_s3 <= {1'b0, seed_exp[7:0], seed_fraction};
    end
  end

  // DELAY LINES
  reg [FLAG_DELAY*33-1:0] rsq_flag_line;
  reg [ SUB_DELAY-1:0] rsq_sub_line;
  reg [HALF_DELAY*32-1:0] rsq_half_line;
  reg [SEED_DELAY*32-1:0] rsq_seed_line;

  always @(posedge clk) begin
    if (en) begin
      rsq_flag_line <= {rsq_flag_line[(FLAG_DELAY-1)*33-1:0], x_special, x_special_value};
      rsq_sub_line  <= {rsq_sub_line[SUB_DELAY-2:0], x_sub};
      rsq_half_line <= {rsq_half_line[(HALF_DELAY-1)*32-1:0], rsq_y0_s3 - 32'h0080_0000};
      rsq_seed_line <= {rsq_seed_line[(SEED_DELAY-1)*32-1:0], rsq_y0_s3};
    end
  end

  wire [31:0] rsq_y0_s5 = rsq_seed_line[1*32+:32];
  wire [31:0] rsq_half_s10 = rsq_half_line[(HALF_DELAY-1)*32+:32];
  wire [31:0] rsq_y0_s12 = rsq_seed_line[(SEED_DELAY-1)*32+:32];
  wire        rsq_sub_s15 = rsq_sub_line[SUB_DELAY-1];
  wire        rsq_special_s17 = rsq_flag_line[FLAG_DELAY*33-1];
  wire [31:0] rsq_special_value_s17 = rsq_flag_line[(FLAG_DELAY-1)*33+:32];

  // NEWTON STEP
  wire [31:0] rsq_xy_s5;
  wire [31:0] rsq_xyy_s7;
  wire [31:0] rsq_residual_s10;
  wire [31:0] rsq_step_s12;
  wire [31:0] rsq_sum_s15;
  wire [31:0] rsq_out_s17;

  emb_fp32_mul u_xy (
      .clk (clk),
      .en  (en),
      .a   (rsq_x_s3),
      .b   (rsq_y0_s3),
      .prod(rsq_xy_s5)
  );

  emb_fp32_mul u_xyy (
      .clk (clk),
      .en  (en),
      .a   (rsq_xy_s5),
      .b   (rsq_y0_s5),
      .prod(rsq_xyy_s7)
  );

  emb_fp32_add u_residual (
      .clk(clk),
      .en (en),
      .a  (FP32_ONE),
      .b  ({!rsq_xyy_s7[31], rsq_xyy_s7[30:0]}),
      .sum(rsq_residual_s10)
  );

  emb_fp32_mul u_step (
      .clk (clk),
      .en  (en),
      .a   (rsq_half_s10),
      .b   (rsq_residual_s10),
      .prod(rsq_step_s12)
  );

  emb_fp32_add u_update (
      .clk(clk),
      .en (en),
      .a  (rsq_y0_s12),
      .b  (rsq_step_s12),
      .sum(rsq_sum_s15)
  );

  // OUTPUT SCALE
  emb_fp32_mul u_scale_out (
      .clk (clk),
      .en  (en),
      .a   (rsq_sum_s15),
      .b   (rsq_sub_s15 ? FP32_TWO_POW_12 : FP32_ONE),
      .prod(rsq_out_s17)
  );

  assign y = rsq_special_s17 ? rsq_special_value_s17 : rsq_out_s17;

endmodule
