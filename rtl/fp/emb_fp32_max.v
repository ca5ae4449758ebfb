// FP32 maximum with NaN propagation and -0 below +0.
module emb_fp32_max (
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] max
);

  `include "emb_defs.vh"

  wire a_nan = (&a[30:23]) & (|a[22:0]);
  wire b_nan = (&b[30:23]) & (|b[22:0]);

  // Map sign-magnitude to an unsigned key so that integer order is FP order.
  wire [31:0] a_key = a[31] ? ~a : {1'b1, a[30:0]};
  wire [31:0] b_key = b[31] ? ~b : {1'b1, b[30:0]};

  assign max = (a_nan | b_nan) ? FP32_QNAN : (a_key < b_key) ? b : a;

endmodule
