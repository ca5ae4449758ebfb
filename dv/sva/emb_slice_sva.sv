// Bound checker for the issue queue credits between emb_rc and emb_rd.
module emb_slice_sva #(
    parameter ISSQ = 12
) (
    input logic clk,
    input logic rst_n,
    input logic lkp_valid,
    input logic [4:0] cred_q,
    input logic c_look_q,
    input logic c_spare_q,
    input logic iss_valid,
    input logic [4:0] isq_level,
    input logic iss_credit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CREDIT SUM
  // A credit is held by emb_rc, rides with a lookup in C, waits in c_spare_q
  // after a lookup that issued no read, sits in the issue register or the
  // queue with its read, or returns on iss_credit.
  int credit_sum;
  assign credit_sum = int'(cred_q) + int'(c_look_q) + int'(c_spare_q) + int'(iss_valid)
                      + int'(isq_level) + int'(iss_credit);

  a_credit_sum :
  assert property (credit_sum == ISSQ)
  else
    $error(
        "issue queue credits sum to %0d: held %0d, C %0b, spare %0b, issue %0b, queued %0d, returning %0b",
        credit_sum,
        cred_q,
        c_look_q,
        c_spare_q,
        iss_valid,
        isq_level,
        iss_credit
    );
  a_lookup_has_credit :
  assert property (lkp_valid |-> cred_q != 5'd0);

endmodule

bind emb_slice emb_slice_sva #(
    .ISSQ(RC_ISSQ)
) u_emb_slice_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lkp_valid(lkp_valid),
    .cred_q(u_rc.cred_q),
    .c_look_q(u_rc.c_look_q),
    .c_spare_q(u_rc.c_spare_q),
    .iss_valid(iss_valid),
    .isq_level(u_rd.isq_level),
    .iss_credit(iss_credit)
);
