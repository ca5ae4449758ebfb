// Formal wrapper of emb_fifo against a shift-register reference queue.
module emb_fifo_formal #(
    parameter WIDTH  = 2,
    parameter DEPTH  = 3,
    parameter ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready
);

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [ ADDR_W:0] level;

  emb_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // REFERENCE QUEUE
  wire             push = in_valid && in_ready;
  wire             pop = out_valid && out_ready;
  reg  [WIDTH-1:0] ref_data  [0:DEPTH-1];
  reg  [ ADDR_W:0] ref_count;
  integer          i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= 0;
    end else begin
      ref_count <= ref_count + push - pop;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (push && (i == ref_count - pop)) begin
          ref_data[i] <= in_data;
        end else if (pop && (i < DEPTH - 1)) begin
          ref_data[i] <= ref_data[i+1];
        end
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      assert (level == ref_count);
      assert (level <= DEPTH);
      assert (in_ready == (level != DEPTH));
      assert (out_valid == (level != 0));
      if (out_valid) begin
        assert (out_data == ref_data[0]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (level == DEPTH && pop);
      cover (level != 0 && pop && push);
    end
  end

endmodule
