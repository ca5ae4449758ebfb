// BF16 to FP32 conversion, exact.
module emb_bf16_to_fp32 (
    input  wire [15:0] in,
    output wire [31:0] out
);

  `include "emb_defs.vh"

  wire nan = (&in[14:7]) & (|in[6:0]);

  assign out = nan ? FP32_QNAN : {in, 16'd0};

endmodule
