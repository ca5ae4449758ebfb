// Reciprocal of an unsigned 32-bit integer, rounded to FP32.
module emb_recip_u32 (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] n,
    output wire [31:0] recip
);

  `include "emb_defs.vh"

  localparam QUOT_W = 24;  // quotient bits below the leading one, guard last
  localparam STEPS = QUOT_W;  // one quotient bit per stage
  /* verilator lint_off UNUSEDPARAM */  // stated for the users of the module
  localparam RECIP_LATENCY = STEPS + 3;  // normalize, first bit, steps, round
  /* verilator lint_on UNUSEDPARAM */
  localparam EXP_W = 8;
  localparam DIV_W = 32;
  localparam [QUOT_W-1:0] QUOT_ONE = 1;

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

  // STAGE 1: NORMALIZE
  // For n = 2^p * m with m in [1, 2), 1 / n is 2 / m scaled by 2^(-p-1), and
  // 2 / m lies in (1, 2) unless n is a power of two.
  wire [5:0] n_lz = lzc32(n);
  wire [31:0] n_norm = n << n_lz[4:0];

  reg [31:0] rcp_div_s1;
  reg [EXP_W-1:0] rcp_exp_s1;
  reg rcp_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      rcp_div_s1  <= n_norm;
      rcp_exp_s1  <= 8'd95 + {3'b000, n_lz[4:0]};
      rcp_zero_s1 <= n_lz[5];
    end
  end

  // STAGE 2: LEADING QUOTIENT BIT
  // The divisor exceeds 2^31, so 2^32 / divisor starts with a one, which is
  // not stored, and leaves 2^32 - divisor as the remainder. Stage k of the
  // vectors below is the register after k restoring steps, and step k sets
  // quotient bit 23 - k.
  reg [DIV_W*STEPS-1:0] rcp_div_q;
  reg [DIV_W*(STEPS+1)-1:0] rcp_rem_q;
  reg [QUOT_W*(STEPS+1)-1:0] rcp_quot_q;
  reg [EXP_W*(STEPS+1)-1:0] rcp_exp_q;
  reg [STEPS:0] rcp_zero_q;
  reg [STEPS:0] rcp_pow2_q;

  always @(posedge clk) begin
    if (en) begin
      rcp_div_q[DIV_W-1:0]   <= rcp_div_s1;
      rcp_rem_q[DIV_W-1:0]   <= ~rcp_div_s1 + 32'd1;
      rcp_quot_q[QUOT_W-1:0] <= {QUOT_W{1'b0}};
      rcp_exp_q[EXP_W-1:0]   <= rcp_exp_s1;
      rcp_zero_q[0]          <= rcp_zero_s1;
      rcp_pow2_q[0]          <= ~(|rcp_div_s1[30:0]);
    end
  end

  // RESTORING STEPS
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [DIV_W-1:0] divisor = rcp_div_q[DIV_W*step+:DIV_W];
      wire [DIV_W-1:0] remainder = rcp_rem_q[DIV_W*step+:DIV_W];
      wire [QUOT_W-1:0] quotient = rcp_quot_q[QUOT_W*step+:QUOT_W];
      wire [DIV_W:0] trial = {remainder, 1'b0} - {1'b0, divisor};
      wire fits = ~trial[DIV_W];

      if (step + 1 < STEPS) begin : g_forward
        always @(posedge clk) begin
          if (en) rcp_div_q[DIV_W*(step+1)+:DIV_W] <= divisor;
        end
      end

      // The remainder stays below the divisor, so its top bit is clear
      // whenever the trial subtract does not fit.
      always @(posedge clk) begin
        if (en) begin
          rcp_rem_q[DIV_W*(step+1)+:DIV_W]   <= fits ? trial[DIV_W-1:0] : {remainder[DIV_W-2:0], 1'b0};
          rcp_quot_q[QUOT_W*(step+1)+:QUOT_W] <= quotient | ((QUOT_ONE << (QUOT_W - 1 - step)) & {QUOT_W{fits}});
          rcp_exp_q[EXP_W*(step+1)+:EXP_W] <= rcp_exp_q[EXP_W*step+:EXP_W];
          rcp_zero_q[step+1] <= rcp_zero_q[step];
          rcp_pow2_q[step+1] <= rcp_pow2_q[step];
        end
      end
    end
  endgenerate

  // ROUND
  wire [QUOT_W-1:0] quot = rcp_quot_q[QUOT_W*STEPS+:QUOT_W];
  wire [EXP_W-1:0] exp_last = rcp_exp_q[EXP_W*STEPS+:EXP_W];
  wire round_up = quot[0] & ((|rcp_rem_q[DIV_W*STEPS+:DIV_W]) | quot[1]);
  wire [30:0] rounded = {exp_last, quot[QUOT_W-1:1]} + {30'd0, round_up};

  reg [31:0] rcp_out_q;

  always @(posedge clk) begin
    if (en) begin
      if (rcp_zero_q[STEPS]) rcp_out_q <= 32'd0;
      else if (rcp_pow2_q[STEPS]) rcp_out_q <= {1'b0, exp_last + 8'd1, 23'd0};
      else rcp_out_q <= {1'b0, rounded};
    end
  end

  assign recip = rcp_out_q;

endmodule
