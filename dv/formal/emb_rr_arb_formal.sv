// Formal wrapper of emb_rr_arb: one-hot grant and a bounded wait.
module emb_rr_arb_formal #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         take
);

  wire [N-1:0] grant;

  emb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .take (take),
      .grant(grant)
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

  // WAIT COUNTS
  // Takes that passed over a requester since it last had the grant or dropped its request.
  reg [3:0] wait_q[0:N-1];
  integer   i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        wait_q[i] <= 4'd0;
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (!req[i] || (take && grant[i])) begin
          wait_q[i] <= 4'd0;
        end else if (take) begin
          wait_q[i] <= wait_q[i] + 4'd1;
        end
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      assert ((grant & ~req) == 0);
      assert ((grant & (grant - 1'b1)) == 0);
      assert ((|grant) == (|req));
      for (i = 0; i < N; i = i + 1) begin
        assert (wait_q[i] < N);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (wait_q[N-1] == N - 1 && take && grant[N-1]);
    end
  end

endmodule
