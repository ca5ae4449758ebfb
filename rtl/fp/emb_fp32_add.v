// FP32 adder with three pipeline stages.
module emb_fp32_add (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] sum
);

  `include "emb_defs.vh"

  localparam EXP_W = 8;
  localparam MANT_W = 24;
  localparam EXT_W = MANT_W + 3;  // mantissa, guard, round, sticky
  localparam LZ_W = 5;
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

  // STAGE 1: ORDER AND ALIGN
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [EXP_W-1:0] b_exp = b[30:23];
  wire a_nan = (&a_exp) & (|a[22:0]);
  wire b_nan = (&b_exp) & (|b[22:0]);
  wire a_inf = (&a_exp) & ~(|a[22:0]);
  wire b_inf = (&b_exp) & ~(|b[22:0]);

  wire [EXP_W-1:0] a_exp_eff = (a_exp == 8'd0) ? 8'd1 : a_exp;
  wire [EXP_W-1:0] b_exp_eff = (b_exp == 8'd0) ? 8'd1 : b_exp;
  wire [EXP_W-1:0] diff_ab = a_exp_eff - b_exp_eff;
  wire [EXP_W-1:0] diff_ba = b_exp_eff - a_exp_eff;

  wire swap = b[30:0] > a[30:0];
  wire [31:0] larger = swap ? b : a;
  wire [30:0] smaller = swap ? a[30:0] : b[30:0];
  wire [EXP_W-1:0] larger_exp_eff = swap ? b_exp_eff : a_exp_eff;
  wire [EXP_W-1:0] exp_diff = swap ? diff_ba : diff_ab;
  wire [MANT_W-1:0] larger_mant = {|larger[30:23], larger[22:0]};
  wire [MANT_W-1:0] smaller_mant = {|smaller[30:23], smaller[22:0]};

  // Shifts of 27 or more leave only the sticky bit.
  wire [LZ_W-1:0] align_shift = (exp_diff > 8'd26) ? 5'd27 : exp_diff[LZ_W-1:0];
  wire [EXT_W-1:0] smaller_ext = {smaller_mant, 3'b000};
  wire [EXT_W-1:0] smaller_shifted = smaller_ext >> align_shift;
  wire [EXT_W-1:0] lost_mask = ~({EXT_W{1'b1}} << align_shift);
  wire align_sticky = |(smaller_ext & lost_mask);

  reg add_sub_s1;
  reg add_sign_s1;
  reg [EXP_W-1:0] add_exp_s1;
  reg [MANT_W-1:0] add_larger_s1;
  reg [EXT_W-1:0] add_smaller_s1;
  reg add_nan_s1;
  reg add_inf_s1;
  reg add_inf_sign_s1;

  always @(posedge clk) begin
    if (en) begin
      add_sub_s1      <= a[31] ^ b[31];
      add_sign_s1     <= larger[31];
      add_exp_s1      <= larger_exp_eff;
      add_larger_s1   <= larger_mant;
      add_smaller_s1  <= {smaller_shifted[EXT_W-1:1], smaller_shifted[0] | align_sticky};
      add_nan_s1      <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
      add_inf_s1      <= a_inf | b_inf;
      add_inf_sign_s1 <= a_inf ? a[31] : b[31];
    end
  end

  // STAGE 2: ADD AND COUNT ZEROS
  wire [EXT_W:0] larger_ext = {1'b0, add_larger_s1, 3'b000};
  wire [EXT_W:0] smaller_aligned = {1'b0, add_smaller_s1};
  wire [EXT_W:0] mag = add_sub_s1 ? larger_ext - smaller_aligned : larger_ext + smaller_aligned;

  // The padding ones cap the count at 27 for a zero sum.
  /* verilator lint_off UNUSEDSIGNAL */  // the count never reaches 32
  wire [5:0] mag_lz = lzc32({mag[EXT_W-1:0], 5'b11111});
  /* verilator lint_on UNUSEDSIGNAL */

  reg add_sub_s2;
  reg add_sign_s2;
  reg [EXP_W-1:0] add_exp_s2;
  reg [EXT_W:0] add_mag_s2;
  reg [LZ_W-1:0] add_lz_s2;
  reg add_nan_s2;
  reg add_inf_s2;
  reg add_inf_sign_s2;

  always @(posedge clk) begin
    if (en) begin
      add_sub_s2      <= add_sub_s1;
      add_sign_s2     <= add_sign_s1;
      add_exp_s2      <= add_exp_s1;
      add_mag_s2      <= mag;
      add_lz_s2       <= mag_lz[LZ_W-1:0];
      add_nan_s2      <= add_nan_s1;
      add_inf_s2      <= add_inf_s1;
      add_inf_sign_s2 <= add_inf_sign_s1;
    end
  end

  // STAGE 3: NORMALIZE AND ROUND
  wire carry = add_mag_s2[EXT_W];
  wire mag_zero = ~carry & (add_lz_s2 == 5'd27);
  wire [EXP_W-1:0] exp_room = add_exp_s2 - 8'd1;
  wire [LZ_W-1:0] left_shift = ({3'b000, add_lz_s2} > exp_room) ? exp_room[LZ_W-1:0] : add_lz_s2;
  wire [EXT_W-1:0] shifted_left = add_mag_s2[EXT_W-1:0] << left_shift;
  wire [EXT_W-1:0] norm = carry ?
      {add_mag_s2[EXT_W:2], add_mag_s2[1] | add_mag_s2[0]} : shifted_left;
  wire [EXP_W:0] exp_norm = carry ?
      {1'b0, add_exp_s2} + 9'd1 : {1'b0, add_exp_s2} - {4'b0000, left_shift};

  wire round_up = norm[2] & (norm[1] | norm[0] | norm[3]);
  wire [EXP_W-1:0] exp_field = norm[EXT_W-1] ? exp_norm[EXP_W-1:0] : 8'd0;
  wire [30:0] rounded = {exp_field, norm[EXT_W-2:3]} + {30'd0, round_up};
  wire overflow = norm[EXT_W-1] & (exp_norm >= 9'd255);
  wire sign_out = mag_zero ? (add_sign_s2 & ~add_sub_s2) : add_sign_s2;

  reg [31:0] add_sum_s3;

  always @(posedge clk) begin
    if (en) begin
      if (add_nan_s2) add_sum_s3 <= FP32_QNAN;
      else if (add_inf_s2) add_sum_s3 <= {add_inf_sign_s2, EXP_MAX, 23'd0};
      else if (overflow) add_sum_s3 <= {add_sign_s2, EXP_MAX, 23'd0};
      else add_sum_s3 <= {sign_out, rounded};
    end
  end

  assign sum = add_sum_s3;

endmodule
