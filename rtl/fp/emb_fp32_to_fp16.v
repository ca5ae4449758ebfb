// FP32 to FP16 conversion, round to nearest even.
module emb_fp32_to_fp16 (
    input  wire [31:0] in,
    output wire [15:0] out
);

  `include "emb_defs.vh"

  localparam MANT_W = 24;
  localparam EXT_W = MANT_W + 2;

  wire sign = in[31];
  wire [7:0] exp = in[30:23];
  wire nan = (&exp) & (|in[22:0]);
  wire infinite = (&exp) & ~(|in[22:0]);

  // Exponents 113 to 142 are normal in FP16, 143 and above overflow, and
  // smaller ones shift right into the subnormal range.
  wire normal = exp >= 8'd113;
  wire overflow = exp >= 8'd143;
  wire [7:0] exp_eff = (exp == 8'd0) ? 8'd1 : exp;
  wire [7:0] sub_shift = 8'd126 - exp_eff;
  wire [4:0] shift = normal ? 5'd13 : (sub_shift > 8'd25) ? 5'd25 : sub_shift[4:0];

  wire [EXT_W-1:0] mant_ext = {|exp, in[22:0], 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */  // shifts of 13 or more clear the upper bits
  wire [EXT_W-1:0] shifted = mant_ext >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXT_W-1:0] lost_mask = ~({EXT_W{1'b1}} << shift);
  wire sticky = shifted[0] | (|(mant_ext & lost_mask));
  wire guard = shifted[1];
  wire round_up = guard & (sticky | shifted[2]);

  wire [4:0] exp_field = normal ? exp[4:0] - 5'd16 : 5'd0;
  wire [14:0] magnitude = {exp_field, shifted[11:2]} + {14'd0, round_up};

  assign out = nan ? FP16_QNAN : (infinite | overflow) ? {sign, 5'h1F, 10'd0} : {sign, magnitude};

endmodule
