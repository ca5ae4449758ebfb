`timescale 1ns/1ps
// Reciprocal square root against the C model, one value per cycle.
module rsqrt_tb;

  import "DPI-C" function int unsigned emb_rsqrt(input int unsigned x);

  localparam int LATENCY = 17;

  bit clk = 0;
  always #1 clk = ~clk;

  logic [31:0] x;
  logic [31:0] y;
  logic [31:0] expect_line[LATENCY];
  int checked = 0;
  int errors = 0;
  int seed = 1;

  emb_fp32_rsqrt dut (
      .clk(clk),
      .en (1'b1),
      .x  (x),
      .y  (y)
  );

  function automatic logic [31:0] pick(int k);
    int unsigned r = $urandom();
    case (k % 16)
      0: return r & 32'h007F_FFFF;  // subnormal
      1: return {1'b0, r[7:0], 23'd0} | (r & 32'h0000_0FFF);
      2: return r;  // any, negative half of the time
      3: return {1'b0, 8'hFF, r[22:0]};  // NaN or infinity
      4: return {r[31], 31'd0};  // zeros
      5: return 32'h3F80_0000 + (r & 32'h00FF_FFFF);  // around 1 and 2
      default: return {1'b0, r[30:0]};
    endcase
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    x = 32'h3F80_0000;
    for (int k = 0; k < 200000 + LATENCY; k++) begin
      @(posedge clk);
      #0.1;
      if (k >= LATENCY) begin
        checked++;
        if (y !== expect_line[LATENCY-1]) begin
          errors++;
          if (errors <= 10) $display("mismatch: y %08x, expected %08x", y, expect_line[LATENCY-1]);
        end
      end
      for (int i = LATENCY - 1; i > 0; i--) expect_line[i] = expect_line[i-1];
      x = pick(k);
      if (k < 64) x = 32'h0000_0001 << (k % 32);
      expect_line[0] = emb_rsqrt(x);
    end
    if (errors == 0) $display("PASS rsqrt %0d values", checked);
    else $fatal(1, "FAIL rsqrt %0d of %0d values", errors, checked);
    $finish;
  end

endmodule
