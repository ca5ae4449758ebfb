// Bound assertions for the control read arbiter.
module emb_crd_arb_sva (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic [3:0] crd_grant,
    input logic [3:0] crd_hold_q,
    input logic cq_req_valid,
    input logic idx_req_valid,
    input logic bxp_req_valid,
    input logic bwd_req_valid,
    input logic crd_bwd_ret,
    input logic [9:0] crd_bwd_beats_q,
    input logic [2:0] crd_yield_q
);

  // GRANT
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> $onehot(crd_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> |(crd_grant & {bwd_req_valid, bxp_req_valid, idx_req_valid, cq_req_valid}));
  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|crd_hold_q) |-> (crd_grant == crd_hold_q));

  // BACKWARD BEATS IN FLIGHT
  a_beats_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_bwd_ret |-> (crd_bwd_beats_q != 10'd0));
  a_yield_bound :
  assert property (@(posedge clk) disable iff (!rst_n) crd_yield_q <= 3'd4);

  // With no backward beat in flight a backward request is never masked, so port 0 always
  // sees a request.
  a_bwd_never_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bxp_req_valid || bwd_req_valid) && (crd_bwd_beats_q == 10'd0) |-> req_valid);

endmodule

bind emb_crd_arb emb_crd_arb_sva u_crd_arb_sva (.*);
