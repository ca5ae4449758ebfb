// Bound checker for emb_fence.
module emb_fence_sva (
    input logic clk,
    input logic rst_n,
    input logic [63:0] fence_valid_q,
    input logic [64*48-1:0] fence_addr_q,
    input logic [47:0] fnc_next_addr,
    input logic fnc_stall
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REGISTERED ANSWER
  // The answer equals a compare of this cycle's entries with the address sent
  // in the cycle before.
  logic [47:0] next_addr_q;
  logic past_valid_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q  <= '0;
      past_valid_q <= 1'b0;
    end else begin
      next_addr_q  <= fnc_next_addr;
      past_valid_q <= 1'b1;
    end
  end

  logic stall_model;
  always_comb begin
    stall_model = 1'b0;
    for (int e = 0; e < 64; e++) begin
      if (fence_valid_q[e] && fence_addr_q[e*48+:48] == next_addr_q) stall_model = 1'b1;
    end
  end

  a_stall_matches_entries :
  assert property (past_valid_q |-> fnc_stall == stall_model);

endmodule

bind emb_fence emb_fence_sva u_emb_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fence_valid_q(fence_valid_q),
    .fence_addr_q(fence_addr_q),
    .fnc_next_addr(fnc_next_addr),
    .fnc_stall(fnc_stall)
);
