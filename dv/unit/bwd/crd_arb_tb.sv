// Testbench of the control read arbiter under random requests and stalls.
module crd_arb_tb;

  `include "emb_defs.vh"

  localparam int CYCLES = 200000;
  localparam int REQUESTERS = 4;

  // CLOCK AND RESET
  bit   clk;
  logic rst_n;

  always #5 clk = !clk;

  // DUT
  logic [REQUESTERS-1:0] req_pending;
  wire [REQUESTERS-1:0] req_granted;
  logic req_ready;
  wire req_valid;
  wire [ADDR_W-1:0] req_addr;
  wire [AXI_LEN_W-1:0] req_len;
  wire [CTRL_ID_W-1:0] req_id;
  logic ret_valid;
  logic [CTRL_ID_W-1:0] ret_id;
  wire [REQUESTERS-1:0] ret_routed;

  emb_crd_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cq_req_valid (req_pending[0]),
      .cq_req_ready (req_granted[0]),
      .cq_req_addr  (48'h0000_0000_1000),
      .cq_req_len   (8'd0),
      .cq_req_id    (6'd3),
      .cq_ret_valid (ret_routed[0]),
      .idx_req_valid(req_pending[1]),
      .idx_req_ready(req_granted[1]),
      .idx_req_addr (48'h0000_0000_2000),
      .idx_req_len  (8'd7),
      .idx_req_id   (6'd20),
      .idx_ret_valid(ret_routed[1]),
      .bxp_req_valid(req_pending[2]),
      .bxp_req_ready(req_granted[2]),
      .bxp_req_addr (48'h0000_0000_3000),
      .bxp_req_len  (8'd7),
      .bxp_req_id   (6'd50),
      .bxp_ret_valid(ret_routed[2]),
      .bwd_req_valid(req_pending[3]),
      .bwd_req_ready(req_granted[3]),
      .bwd_req_addr (48'h0000_0000_4000),
      .bwd_req_len  (8'd15),
      .bwd_req_id   (6'd60),
      .bwd_ret_valid(ret_routed[3]),
      .fwd_rows     (1'b0),
      .bwd_read_limit('0),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_id       (req_id),
      .ret_valid    (ret_valid),
      .ret_id       (ret_id)
  );

  // CHECKS
  int errors;
  bit decided_before;  // the burst at the output waited, so it was decided in an earlier cycle
  int waits[REQUESTERS];
  int wait_max;  // forward requesters
  int bwd_wait_max;  // backward requesters, which yield to forward bursts

  // A backward requester waits for at most CRD_YIELD_MAX forward bursts, up to two more in the
  // round-robin, the other backward requester's turn, and the same again.
  localparam int BWD_WAIT_LIMIT = 2 * (CRD_YIELD_MAX + 2) + 1;

  function automatic int owner_of(int id);
    if (id < CQ_CTRL_IDS) return 0;
    if (id < BXP_CTRL_ID_BASE) return 1;
    if (id < BWD_CTRL_ID_BASE) return 2;
    return 3;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR crd_arb: %s (time %0t)", msg, $time);
  endtask

  `include "dv/unit/bwd/crd_arb_order.svh"

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        automatic int want = arb_order_want(req_pending);
        if (!$onehot(req_granted)) fail($sformatf("grant %b is not one-hot", req_granted));
        else if (!decided_before && !req_granted[want])
          fail($sformatf("served %b, the turn after %0d is %0d", req_granted, arb_last, want));
        arb_order_serve(req_pending, req_granted);
        for (int k = 0; k < REQUESTERS; k++) begin
          if (req_granted[k]) begin
            waits[k] = 0;
          end else if (req_pending[k]) begin
            waits[k]++;
            if (k < 2 && waits[k] > wait_max) wait_max = waits[k];
            if (k >= 2 && waits[k] > bwd_wait_max) bwd_wait_max = waits[k];
          end
        end
      end
      if (req_valid) decided_before = !req_ready;
      if (ret_valid && (ret_routed != (4'b0001 << owner_of(int'(ret_id)))))
        fail($sformatf("return ID %0d routed to %b", ret_id, ret_routed));
    end
  end

  // A request stays until it is served, as every requester's handshake requires.
  always @(posedge clk) begin
    for (int k = 0; k < REQUESTERS; k++) begin
      if (!rst_n) req_pending[k] <= 1'b0;
      else if (req_granted[k]) req_pending[k] <= 1'b0;
      else if (!req_pending[k] && $urandom_range(0, 99) < 30) req_pending[k] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    req_ready = ($urandom_range(0, 99) < 40);
    ret_valid = ($urandom_range(0, 99) < 50);
    ret_id = CTRL_ID_W'($urandom_range(0, CTRL_IDS - 1));
  end

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    arb_order_reset();
    decided_before = 0;
    wait_max = 0;
    bwd_wait_max = 0;
    foreach (waits[k]) waits[k] = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    repeat (CYCLES) @(posedge clk);
    $display("METRIC crd_arb_wait_grants max=%0d limit=%0d", wait_max, REQUESTERS - 1);
    $display("METRIC crd_arb_bwd_wait_grants max=%0d limit=%0d", bwd_wait_max, BWD_WAIT_LIMIT);
    if (wait_max > REQUESTERS - 1)
      fail($sformatf("a forward requester waited for %0d other bursts", wait_max));
    if (bwd_wait_max > BWD_WAIT_LIMIT)
      fail($sformatf("a backward requester waited for %0d other bursts", bwd_wait_max));
    if (errors == 0) begin
      $display("PASS crd_arb_rr seed=%0d cycles=%0d", seed, CYCLES);
      $display("1 passed, 0 failed, 0 known");
    end else begin
      $display("FAIL crd_arb_rr seed=%0d errors=%0d", seed, errors);
      $fatal(1, "control read arbiter test failed");
    end
    $finish;
  end

endmodule
