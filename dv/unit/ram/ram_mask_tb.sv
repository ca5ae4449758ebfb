// Testbench of the masked RAM wrapper, with the macro mapping on.
module ram_mask_tb;

  // SHAPES
  // The stream buffer banks of the two builds, the same shape left in flops, and a shape that
  // takes two macro columns and two rows.
  localparam int NUM_SHAPES = 4;
  localparam int WIDTH[NUM_SHAPES] = '{64, 64, 64, 100};
  localparam int DEPTH[NUM_SHAPES] = '{64, 128, 64, 200};
  localparam int ADDR_W[NUM_SHAPES] = '{6, 7, 6, 8};
  localparam int FLOP_BITS[NUM_SHAPES] = '{0, 4096, 4096, 4096};

  logic clk = 1'b0;
  logic start = 1'b0;
  int   seed;

  always #5 clk = !clk;

  logic [NUM_SHAPES-1:0] done[2];
  int errors[2][NUM_SHAPES];
  int reads[2][NUM_SHAPES];
  int partial_writes[2][NUM_SHAPES];

  for (genvar hold = 0; hold < 2; hold++) begin : g_hold
    for (genvar shape = 0; shape < NUM_SHAPES; shape++) begin : g_shape
      ram_check_1r1w_mask #(
          .WIDTH    (WIDTH[shape]),
          .DEPTH    (DEPTH[shape]),
          .ADDR_W   (ADDR_W[shape]),
          .FLOP_BITS(FLOP_BITS[shape]),
          .HOLD     (hold)
      ) u_check (
          .clk           (clk),
          .start         (start),
          .done          (done[hold][shape]),
          .errors        (errors[hold][shape]),
          .reads         (reads[hold][shape]),
          .partial_writes(partial_writes[hold][shape])
      );
    end
  end

  // RUN
  initial begin
    int failed;
    bit ok;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    start = 1'b1;

    fork
      wait (&done[0] && &done[1]);
      begin
        repeat (2_000_000) @(posedge clk);
        $display("FAIL ram_mask watchdog: traffic did not finish");
        $finish;
      end
    join_any

    failed = 0;
    for (int hold = 0; hold < 2; hold++) begin
      for (int shape = 0; shape < NUM_SHAPES; shape++) begin
        ok = (errors[hold][shape] == 0) && (reads[hold][shape] > 0)
            && (partial_writes[hold][shape] > 0);
        if (!ok) begin
          failed++;
        end
        $display("%s ram_1r1w_mask %0dx%0d flop_bits=%0d hold=%0d reads=%0d partial=%0d errors=%0d",
                 ok ? "PASS" : "FAIL", WIDTH[shape], DEPTH[shape], FLOP_BITS[shape], hold,
                 reads[hold][shape], partial_writes[hold][shape], errors[hold][shape]);
      end
    end
    $display("%0d passed, %0d failed", 2 * NUM_SHAPES - failed, failed);
    if (failed != 0) begin
      $fatal(1, "ram_mask: %0d shapes failed", failed);
    end
    $finish;
  end

endmodule
