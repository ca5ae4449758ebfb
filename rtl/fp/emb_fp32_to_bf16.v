// FP32 to BF16 conversion, round to nearest even.
module emb_fp32_to_bf16 (
    input  wire [31:0] in,
    output wire [15:0] out
);

  `include "emb_defs.vh"

  wire nan = (&in[30:23]) & (|in[22:0]);
  wire round_up = in[15] & ((|in[14:0]) | in[16]);

  // A carry out of the fraction moves into the exponent, up to infinity.
  wire [14:0] magnitude = in[30:16] + {14'd0, round_up};

  assign out = nan ? BF16_QNAN : {in[31], magnitude};

endmodule
