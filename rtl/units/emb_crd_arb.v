// Control read arbiter between the command fetcher, the expanders and the gradient fetch.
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
    fwd_rows,
    bwd_read_limit,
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
  input wire fwd_rows;  // forward row tokens wait at port 0
  input wire [BWD_LIMIT_W-1:0] bwd_read_limit;
  output wire req_valid;
  input wire req_ready;
  output wire [ADDR_W-1:0] req_addr;
  output wire [AXI_LEN_W-1:0] req_len;
  output wire [CTRL_ID_W-1:0] req_id;
  input wire ret_valid;
  input wire [CTRL_ID_W-1:0] ret_id;

  // RETURN ROUTING BY ID RANGE
  wire crd_ret_to_cq = (ret_id < CQ_CTRL_IDS[CTRL_ID_W-1:0]);
  wire crd_ret_to_bxp = (ret_id >= BXP_CTRL_ID_BASE[CTRL_ID_W-1:0]) &&
                        (ret_id < BWD_CTRL_ID_BASE[CTRL_ID_W-1:0]);
  wire crd_ret_to_bwd = (ret_id >= BWD_CTRL_ID_BASE[CTRL_ID_W-1:0]);

  // BACKWARD BEATS IN FLIGHT
  // While forward rows wait at port 0, a backward burst starts only below the read limit, or
  // with no backward beat in flight, the same share rule as optimizer reads in the ROB.
  reg [CRD_BWD_BEATS_W-1:0] crd_bwd_beats_q;
  reg crd_fwd_rows_q;
  wire [REQUESTERS-1:0] crd_grant;
  wire crd_take = req_valid && req_ready;
  wire crd_bwd_take = crd_take && (crd_grant[2] || crd_grant[3]);
  wire crd_bwd_ret = ret_valid && (crd_ret_to_bxp || crd_ret_to_bwd);
  wire [CRD_BWD_BEATS_W-1:0] crd_bwd_add = crd_bwd_take ?
      {{(CRD_BWD_BEATS_W - AXI_LEN_W) {1'b0}}, req_len} + 1'b1 : {CRD_BWD_BEATS_W{1'b0}};
  wire crd_bwd_room = (crd_bwd_beats_q == {CRD_BWD_BEATS_W{1'b0}}) ||
                      ({{(CRD_BWD_BEATS_W - BWD_LIMIT_W) {1'b0}}, bwd_read_limit} > crd_bwd_beats_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_bwd_beats_q <= {CRD_BWD_BEATS_W{1'b0}};
      crd_fwd_rows_q  <= 1'b0;
    end else begin
      crd_bwd_beats_q <= crd_bwd_beats_q + crd_bwd_add - {{(CRD_BWD_BEATS_W - 1) {1'b0}}, crd_bwd_ret};
      crd_fwd_rows_q  <= fwd_rows;
    end
  end

  // FORWARD FIRST
  // Command and forward expander bursts go ahead of backward bursts, but after CRD_YIELD_MAX
  // of them in a row a waiting backward burst joins the round-robin again.
  reg [CRD_YIELD_W-1:0] crd_yield_q;
  wire crd_fwd_req = cq_req_valid || idx_req_valid;
  wire crd_bwd_req = bxp_req_valid || bwd_req_valid;
  wire crd_yield_done = (crd_yield_q == CRD_YIELD_MAX[CRD_YIELD_W-1:0]);
  wire crd_bwd_ok = (!crd_fwd_req || crd_yield_done) && (!crd_fwd_rows_q || crd_bwd_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_yield_q <= {CRD_YIELD_W{1'b0}};
    end else if (crd_bwd_take) begin
      crd_yield_q <= {CRD_YIELD_W{1'b0}};
    end else if (crd_take && crd_bwd_req && !crd_yield_done) begin
      crd_yield_q <= crd_yield_q + 1'b1;
    end
  end

  // BACKWARD TURNS
  // The backward requesters alternate between themselves. The round-robin alone would hand
  // every opening to emb_bxp, because forward grants keep moving the turn below it.
  reg crd_bxp_last_q;
  wire crd_bxp_ok = crd_bwd_ok && !(bwd_req_valid && crd_bxp_last_q);
  wire crd_grad_ok = crd_bwd_ok && !(bxp_req_valid && !crd_bxp_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_bxp_last_q <= 1'b0;
    end else if (crd_bwd_take) begin
      crd_bxp_last_q <= crd_grant[2];
    end
  end

  // REQUEST ARBITRATION
  // Every requester gets one burst per turn. A burst that waits for ready keeps its grant and
  // is the only request the arbiter sees, so the turn moves past the requester actually served.
  wire [REQUESTERS-1:0] crd_req = {bwd_req_valid && crd_grad_ok, bxp_req_valid && crd_bxp_ok,
                                   idx_req_valid, cq_req_valid};
  reg  [REQUESTERS-1:0] crd_hold_q;
  wire [REQUESTERS-1:0] crd_arb_req = (|crd_hold_q) ? crd_hold_q : crd_req;

  emb_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (crd_arb_req),
      .take (crd_take),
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

  assign req_valid = |crd_arb_req;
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

  assign cq_ret_valid  = ret_valid && crd_ret_to_cq;
  assign idx_ret_valid = ret_valid && !crd_ret_to_cq && !crd_ret_to_bxp && !crd_ret_to_bwd;
  assign bxp_ret_valid = ret_valid && crd_ret_to_bxp;
  assign bwd_ret_valid = ret_valid && crd_ret_to_bwd;

endmodule
