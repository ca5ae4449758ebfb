// Control read arbiter between the command fetcher and the three expander units.
module emb_crd_arb (
    clk,
    rst_n,
    cq_req_valid,
    cq_req_ready,
    cq_req_addr,
    cq_req_len,
    cq_req_id,
    cq_ret_valid,
    idx_req_valid,
    idx_req_ready,
    idx_req_addr,
    idx_req_len,
    idx_req_id,
    idx_ret_valid,
    bxp_req_valid,
    bxp_req_ready,
    bxp_req_addr,
    bxp_req_len,
    bxp_req_id,
    bxp_ret_valid,
    bwd_req_valid,
    bwd_req_ready,
    bwd_req_addr,
    bwd_req_len,
    bwd_req_id,
    bwd_ret_valid,
    req_valid,
    req_ready,
    req_addr,
    req_len,
    req_id,
    ret_valid,
    ret_id
);

  `include "emb_defs.vh"

  localparam REQUESTERS = 4;

  input wire clk;
  input wire rst_n;
  input wire cq_req_valid;
  output wire cq_req_ready;
  input wire [ADDR_W-1:0] cq_req_addr;
  input wire [AXI_LEN_W-1:0] cq_req_len;
  input wire [CTRL_ID_W-1:0] cq_req_id;
  output wire cq_ret_valid;
  input wire idx_req_valid;
  output wire idx_req_ready;
  input wire [ADDR_W-1:0] idx_req_addr;
  input wire [AXI_LEN_W-1:0] idx_req_len;
  input wire [CTRL_ID_W-1:0] idx_req_id;
  output wire idx_ret_valid;
  input wire bxp_req_valid;
  output wire bxp_req_ready;
  input wire [ADDR_W-1:0] bxp_req_addr;
  input wire [AXI_LEN_W-1:0] bxp_req_len;
  input wire [CTRL_ID_W-1:0] bxp_req_id;
  output wire bxp_ret_valid;
  input wire bwd_req_valid;
  output wire bwd_req_ready;
  input wire [ADDR_W-1:0] bwd_req_addr;
  input wire [AXI_LEN_W-1:0] bwd_req_len;
  input wire [CTRL_ID_W-1:0] bwd_req_id;
  output wire bwd_ret_valid;
  output wire req_valid;
  input wire req_ready;
  output wire [ADDR_W-1:0] req_addr;
  output wire [AXI_LEN_W-1:0] req_len;
  output wire [CTRL_ID_W-1:0] req_id;
  input wire ret_valid;
  input wire [CTRL_ID_W-1:0] ret_id;

  // REQUEST ARBITRATION
  // Every requester gets one burst per turn. A burst that waits for ready keeps its grant and
  // is the only request the arbiter sees, so the turn moves past the requester actually served.
  wire [REQUESTERS-1:0] crd_req = {bwd_req_valid, bxp_req_valid, idx_req_valid, cq_req_valid};
  wire [REQUESTERS-1:0] crd_grant;
  reg  [REQUESTERS-1:0] crd_hold_q;

  emb_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  ((|crd_hold_q) ? crd_hold_q : crd_req),
      .take (req_valid && req_ready),
      .grant(crd_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_hold_q <= {REQUESTERS{1'b0}};
    end else if (req_valid && !req_ready) begin
      crd_hold_q <= crd_grant;
    end else begin
      crd_hold_q <= {REQUESTERS{1'b0}};
    end
  end

  assign req_valid = |crd_req;
  assign req_addr  = ({ADDR_W{crd_grant[0]}} & cq_req_addr) |
                     ({ADDR_W{crd_grant[1]}} & idx_req_addr) |
                     ({ADDR_W{crd_grant[2]}} & bxp_req_addr) |
                     ({ADDR_W{crd_grant[3]}} & bwd_req_addr);
  assign req_len   = ({AXI_LEN_W{crd_grant[0]}} & cq_req_len) |
                     ({AXI_LEN_W{crd_grant[1]}} & idx_req_len) |
                     ({AXI_LEN_W{crd_grant[2]}} & bxp_req_len) |
                     ({AXI_LEN_W{crd_grant[3]}} & bwd_req_len);
  assign req_id    = ({CTRL_ID_W{crd_grant[0]}} & cq_req_id) |
                     ({CTRL_ID_W{crd_grant[1]}} & idx_req_id) |
                     ({CTRL_ID_W{crd_grant[2]}} & bxp_req_id) |
                     ({CTRL_ID_W{crd_grant[3]}} & bwd_req_id);

  assign cq_req_ready = req_ready && crd_grant[0];
  assign idx_req_ready = req_ready && crd_grant[1];
  assign bxp_req_ready = req_ready && crd_grant[2];
  assign bwd_req_ready = req_ready && crd_grant[3];

  // RETURN ROUTING BY ID RANGE
  wire crd_ret_to_cq = (ret_id < CQ_CTRL_IDS[CTRL_ID_W-1:0]);
  wire crd_ret_to_bxp = (ret_id >= BXP_CTRL_ID_BASE[CTRL_ID_W-1:0]) &&
                        (ret_id < BWD_CTRL_ID_BASE[CTRL_ID_W-1:0]);
  wire crd_ret_to_bwd = (ret_id >= BWD_CTRL_ID_BASE[CTRL_ID_W-1:0]);

  assign cq_ret_valid  = ret_valid && crd_ret_to_cq;
  assign idx_ret_valid = ret_valid && !crd_ret_to_cq && !crd_ret_to_bxp && !crd_ret_to_bwd;
  assign bxp_ret_valid = ret_valid && crd_ret_to_bxp;
  assign bwd_ret_valid = ret_valid && crd_ret_to_bwd;

endmodule
