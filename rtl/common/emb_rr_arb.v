// Round-robin arbiter with a one-hot combinational grant.
module emb_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         take,
    output wire [N-1:0] grant
);

  reg  [  N-1:0] arb_mask;  // requesters above the last grant
  wire [  N-1:0] arb_req_high = req & arb_mask;
  wire [  N-1:0] arb_grant_high = arb_req_high & ~(arb_req_high - 1'b1);
  wire [  N-1:0] arb_grant_all = req & ~(req - 1'b1);

  assign grant = (|arb_req_high) ? arb_grant_high : arb_grant_all;

  // PRIORITY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (take && (|req)) begin
      arb_mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
