// Testbench of the RAM wrappers on every shape the two builds use, with the macro mapping on.
module ram_tb;

  // SHAPES
  // The first rows are the shapes of the two builds, the last ones reach the macros and
  // tilings that no build uses.
  localparam int NUM_1P = 9;
  localparam int WIDTH_1P[NUM_1P] = '{512, 512, 256, 256, 35, 300, 100, 39, 64};
  localparam int DEPTH_1P[NUM_1P] = '{256, 64, 256, 64, 32, 200, 1000, 2000, 1024};
  localparam int ADDR_W_1P[NUM_1P] = '{8, 6, 8, 6, 5, 8, 10, 11, 10};

  localparam int NUM_1R1W = 26;
  localparam int WIDTH_1R1W[NUM_1R1W] = '{
      1024,
      515,
      98,
      111,
      225,
      512,
      119,
      128,
      142,
      1024,
      96,
      512,
      512,
      512,
      138,
      97,
      225,
      256,
      33,
      140,
      256,
      512,
      32,
      46,
      64,
      70
  };
  localparam int DEPTH_1R1W[NUM_1R1W] = '{
      128,
      512,
      512,
      256,
      128,
      32,
      128,
      64,
      32,
      512,
      512,
      128,
      16,
      256,
      32,
      512,
      64,
      32,
      128,
      32,
      128,
      1024,
      64,
      100,
      200,
      96
  };
  localparam int ADDR_W_1R1W[NUM_1R1W] = '{
      7,
      9,
      9,
      8,
      7,
      5,
      7,
      6,
      5,
      9,
      9,
      7,
      4,
      8,
      5,
      9,
      6,
      5,
      7,
      5,
      7,
      10,
      6,
      7,
      8,
      7
  };

  // The masked wrapper on the stream buffer banks of the two builds, the same shape left in
  // flops, and a shape that takes two macro columns and two rows.
  localparam int NUM_MASK = 4;
  localparam int WIDTH_MASK[NUM_MASK] = '{64, 64, 64, 100};
  localparam int DEPTH_MASK[NUM_MASK] = '{64, 128, 64, 200};
  localparam int ADDR_W_MASK[NUM_MASK] = '{6, 7, 6, 8};
  localparam int FLOP_BITS_MASK[NUM_MASK] = '{0, 4096, 4096, 4096};

  logic clk = 1'b0;
  logic start = 1'b0;
  int   seed;

  always #5 clk = !clk;

  // Every shape runs twice, without and with the read word hold.
  logic [NUM_1P-1:0] done_1p[2];
  int errors_1p[2][NUM_1P];
  int reads_1p[2][NUM_1P];
  logic [NUM_1R1W-1:0] done_1r1w[2];
  int errors_1r1w[2][NUM_1R1W];
  int reads_1r1w[2][NUM_1R1W];
  int collisions_1r1w[2][NUM_1R1W];
  logic [NUM_MASK-1:0] done_mask[2];
  int errors_mask[2][NUM_MASK];
  int reads_mask[2][NUM_MASK];
  int partial_mask[2][NUM_MASK];

  for (genvar hold = 0; hold < 2; hold++) begin : g_hold
    for (genvar shape = 0; shape < NUM_1P; shape++) begin : g_1p
      ram_check_1p #(
          .WIDTH (WIDTH_1P[shape]),
          .DEPTH (DEPTH_1P[shape]),
          .ADDR_W(ADDR_W_1P[shape]),
          .HOLD  (hold)
      ) u_check (
          .clk   (clk),
          .start (start),
          .done  (done_1p[hold][shape]),
          .errors(errors_1p[hold][shape]),
          .reads (reads_1p[hold][shape])
      );
    end

    for (genvar shape = 0; shape < NUM_1R1W; shape++) begin : g_1r1w
      ram_check_1r1w #(
          .WIDTH (WIDTH_1R1W[shape]),
          .DEPTH (DEPTH_1R1W[shape]),
          .ADDR_W(ADDR_W_1R1W[shape]),
          .HOLD  (hold)
      ) u_check (
          .clk           (clk),
          .start         (start),
          .done          (done_1r1w[hold][shape]),
          .errors        (errors_1r1w[hold][shape]),
          .reads         (reads_1r1w[hold][shape]),
          .collisions    (collisions_1r1w[hold][shape]),
          .partial_writes()
      );
    end

    for (genvar shape = 0; shape < NUM_MASK; shape++) begin : g_mask
      ram_check_1r1w #(
          .WIDTH    (WIDTH_MASK[shape]),
          .DEPTH    (DEPTH_MASK[shape]),
          .ADDR_W   (ADDR_W_MASK[shape]),
          .HOLD     (hold),
          .MASK     (1),
          .FLOP_BITS(FLOP_BITS_MASK[shape])
      ) u_check (
          .clk           (clk),
          .start         (start),
          .done          (done_mask[hold][shape]),
          .errors        (errors_mask[hold][shape]),
          .reads         (reads_mask[hold][shape]),
          .collisions    (),
          .partial_writes(partial_mask[hold][shape])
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
      wait (&done_1p[0] && &done_1p[1] && &done_1r1w[0] && &done_1r1w[1] && &done_mask[0] &&
            &done_mask[1]);
      begin
        repeat (2_000_000) @(posedge clk);
        $display("FAIL ram watchdog: traffic did not finish");
        $finish;
      end
    join_any

    failed = 0;
    for (int hold = 0; hold < 2; hold++) begin
      for (int shape = 0; shape < NUM_1P; shape++) begin
        ok = (errors_1p[hold][shape] == 0) && (reads_1p[hold][shape] > 0);
        if (!ok) begin
          failed++;
        end
        $display("%s ram_1p %0dx%0d hold=%0d reads=%0d errors=%0d", ok ? "PASS" : "FAIL",
                 WIDTH_1P[shape], DEPTH_1P[shape], hold, reads_1p[hold][shape],
                 errors_1p[hold][shape]);
      end
      for (int shape = 0; shape < NUM_1R1W; shape++) begin
        ok = (errors_1r1w[hold][shape] == 0) && (reads_1r1w[hold][shape] > 0)
            && (collisions_1r1w[hold][shape] > 0);
        if (!ok) begin
          failed++;
        end
        $display("%s ram_1r1w %0dx%0d hold=%0d reads=%0d collisions=%0d errors=%0d",
                 ok ? "PASS" : "FAIL", WIDTH_1R1W[shape], DEPTH_1R1W[shape], hold,
                 reads_1r1w[hold][shape], collisions_1r1w[hold][shape], errors_1r1w[hold][shape]);
      end
      for (int shape = 0; shape < NUM_MASK; shape++) begin
        ok = (errors_mask[hold][shape] == 0) && (reads_mask[hold][shape] > 0)
            && (partial_mask[hold][shape] > 0);
        if (!ok) begin
          failed++;
        end
        $display(
            "%s ram_1r1w_mask %0dx%0d flop_bits=%0d hold=%0d reads=%0d partial=%0d errors=%0d",
            ok ? "PASS" : "FAIL", WIDTH_MASK[shape], DEPTH_MASK[shape], FLOP_BITS_MASK[shape],
            hold, reads_mask[hold][shape], partial_mask[hold][shape], errors_mask[hold][shape]);
      end
    end
    $display("%0d passed, %0d failed", 2 * (NUM_1P + NUM_1R1W + NUM_MASK) - failed, failed);
    if (failed != 0) begin
      $fatal(1, "ram: %0d shapes failed", failed);
    end
    $finish;
  end

endmodule
