// Testbench of the control read arbiter under random requests and stalls.
module crd_arb_tb;

  `include "emb_defs.vh"

  localparam int CYCLES = 200000;
  localparam int REQUESTERS = 4;
  localparam int RESET_ROUNDS = 600;
  localparam int LIMIT_CYCLES = 64000;
  localparam int BWD_BURSTS_MAX = 8;  // control IDs of each backward requester
  localparam string BUILD = (LANES == 32) ? "large" : "small";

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
  logic fwd_rows;
  logic [BWD_LIMIT_W-1:0] read_limit;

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
      .fwd_rows     (fwd_rows),
      .bwd_read_limit(read_limit),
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
  string test_name;
  bit decided_before;  // the burst at the output waited, so it was decided in an earlier cycle
  int waits[REQUESTERS];
  int wait_max;  // forward requesters
  int bwd_wait_max;  // backward requesters, which yield to forward bursts
  int resets;
  bit in_reset;
  bit limit_test;  // forward rows and the read limit move, and returns follow the bursts
  bit rows_before;  // fwd_rows in the previous cycle
  int bwd_beats;  // backward beats granted and not yet returned
  int capped_cycles;  // cycles in which the limit held a waiting backward burst back
  int capped_grants;  // backward grants while forward rows waited, with beats in flight

  // BURSTS IN FLIGHT
  typedef struct {
    int owner;
    int beats;
  } burst_t;
  burst_t in_flight[$];
  int bursts_of[REQUESTERS];

  function automatic int id_of(int owner);
    case (owner)
      0: return 3;
      1: return 20;
      2: return 50;
      default: return 60;
    endcase
  endfunction

  // A backward requester waits for at most CRD_YIELD_MAX forward bursts, up to two more in the
  // round-robin, the other backward requester's turn, and the same again.
  localparam int BWD_WAIT_LIMIT = 2 * (CRD_YIELD_MAX + 2) + 1;

  `include "dv/unit/unit_verdict.svh"

  function automatic int owner_of(int id);
    if (id < CQ_CTRL_IDS) return 0;
    if (id < BXP_CTRL_ID_BASE) return 1;
    if (id < BWD_CTRL_ID_BASE) return 2;
    return 3;
  endfunction

  // Each requester has an address of its own.
  function automatic int requester_of(logic [ADDR_W-1:0] addr);
    return int'(addr >> 12) - 1;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s (time %0t)", test_name, msg, $time);
  endtask

  `include "dv/unit/bwd/crd_arb_order.svh"

  // A decision is checked in the cycle it is made, also when the burst then waits for ready.
  always @(posedge clk) begin
    if (!rst_n) begin
      arb_order_reset();
      decided_before = 0;
      foreach (waits[k]) waits[k] = 0;
      in_reset = 1;
      rows_before = 0;
      bwd_beats = 0;
    end else begin
      // The limit acts on the forward rows of the previous cycle and the beats before this
      // cycle's grant and return.
      arb_bwd_capped = rows_before && (bwd_beats != 0) && (bwd_beats >= int'(read_limit));
      if (arb_bwd_capped && (req_pending[2] || req_pending[3])) capped_cycles++;
      // The arbiter is combinational from its requests, so a request in the first cycle after
      // a reset is offered in that cycle.
      if (in_reset && (|req_pending) && !req_valid)
        fail($sformatf("requests %b not offered in the first cycle after reset", req_pending));
      in_reset = 0;
      if (req_valid && !decided_before) begin
        automatic int want = arb_order_want(req_pending);
        automatic int got = requester_of(req_addr);
        if (got != want)
          fail($sformatf("granted %0d, the turn after %0d is %0d", got, arb_last, want));
      end
      if (!req_valid && arb_order_want(req_pending) >= 0)
        fail($sformatf("requests %b, none granted", req_pending));
      if (req_valid && req_ready) begin
        automatic int got = requester_of(req_addr);
        if (!$onehot(req_granted)) fail($sformatf("grant %b is not one-hot", req_granted));
        if (got >= 2) begin
          if (rows_before && bwd_beats != 0) capped_grants++;
          bwd_beats += int'(req_len) + 1;
        end
        if (limit_test && got >= 2) begin
          in_flight.push_back('{got, int'(req_len) + 1});
          bursts_of[got]++;
        end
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
      decided_before = req_valid && !req_ready;
      if (ret_valid && (ret_routed != (4'b0001 << owner_of(int'(ret_id)))))
        fail($sformatf("return ID %0d routed to %b", ret_id, ret_routed));
      if (ret_valid && owner_of(int'(ret_id)) >= 2) bwd_beats--;
      rows_before = fwd_rows;
    end
  end

  // A request stays until it is served, as every requester's handshake requires.
  always @(posedge clk) begin
    for (int k = 0; k < REQUESTERS; k++) begin
      if (!rst_n) req_pending[k] <= 1'b0;
      else if (req_granted[k]) req_pending[k] <= 1'b0;
      else if (!req_pending[k] && (!limit_test || k < 2 || bursts_of[k] < BWD_BURSTS_MAX) &&
               $urandom_range(0, 99) < ((limit_test && k < 2) ? 10 : 30))
        req_pending[k] <= 1'b1;
    end
  end

  // In the limit test the returns are those of the backward bursts, which the arbiter counts,
  // and otherwise random IDs.
  always @(negedge clk) begin
    req_ready = ($urandom_range(0, 99) < 40);
    if (!limit_test) begin
      ret_valid = ($urandom_range(0, 99) < 50);
      ret_id = CTRL_ID_W'($urandom_range(0, CTRL_IDS - 1));
    end else begin
      if ($urandom_range(0, 99) < 3) fwd_rows = !fwd_rows;
      ret_valid = (in_flight.size() != 0) && ($urandom_range(0, 99) < 50);
      if (ret_valid) begin
        automatic int pick = $urandom_range(0, in_flight.size() - 1);
        ret_id = CTRL_ID_W'(id_of(in_flight[pick].owner));
        in_flight[pick].beats--;
        if (in_flight[pick].beats == 0) begin
          bursts_of[in_flight[pick].owner]--;
          in_flight.delete(pick);
        end
      end
    end
  end

  // RESET IN MID-TRAFFIC
  // The reset falls anywhere in a cycle, and the requests of the first cycle after it are set
  // before that cycle's edge. Every fourth reset leaves only the two backward requesters.
  task automatic reset_mid_traffic(int round);
    logic [REQUESTERS-1:0] first;
    #($urandom_range(1, 9)) rst_n = 0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    first = (round % 4 == 0) ? 4'b1100 : REQUESTERS'($urandom_range(1, 15));
    #1 rst_n = 1;
    req_pending = first;
    @(posedge clk);
    resets++;
  endtask

  task automatic start_test(string name);
    test_name = name;
    errors = 0;
    wait_max = 0;
    bwd_wait_max = 0;
    resets = 0;
    capped_cycles = 0;
    capped_grants = 0;
    in_flight.delete();
    foreach (bursts_of[k]) bursts_of[k] = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  task automatic check_waits();
    $display("METRIC crd_arb_wait_grants test=%s max=%0d limit=%0d", test_name, wait_max,
             REQUESTERS - 1);
    $display("METRIC crd_arb_bwd_wait_grants test=%s max=%0d limit=%0d", test_name,
             bwd_wait_max, BWD_WAIT_LIMIT);
    if (wait_max > REQUESTERS - 1)
      fail($sformatf("a forward requester waited for %0d other bursts", wait_max));
    // The read limit may hold a backward burst back for longer.
    if (!limit_test && bwd_wait_max > BWD_WAIT_LIMIT)
      fail($sformatf("a backward requester waited for %0d other bursts", bwd_wait_max));
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_test_args();
    void'($urandom(seed));
    rst_n = 0;
    limit_test = 0;
    fwd_rows = 0;
    read_limit = '0;

    if (test_selected("crd_arb_rr")) begin
      start_test("crd_arb_rr");
      repeat (CYCLES) @(posedge clk);
      check_waits();
      test_verdict(test_name, BUILD, seed, errors, $sformatf("cycles=%0d", CYCLES));
    end

    if (test_selected("crd_arb_reset")) begin
      start_test("crd_arb_reset");
      for (int round = 0; round < RESET_ROUNDS; round++) begin
        repeat ($urandom_range(5, 300)) @(posedge clk);
        reset_mid_traffic(round);
      end
      repeat (100) @(posedge clk);
      check_waits();
      test_verdict(test_name, BUILD, seed, errors, $sformatf("resets=%0d", resets));
    end

    // Limits of 0 and 1 let one backward burst at a time, 1,023 never holds one back.
    if (test_selected("crd_arb_limit")) begin
      automatic int limits[8] = '{16, 0, 1, 8, 24, 40, 1023, 100};
      limit_test = 1;
      start_test("crd_arb_limit");
      foreach (limits[n]) begin
        @(negedge clk);
        read_limit = BWD_LIMIT_W'(limits[n]);
        repeat (LIMIT_CYCLES / 8) @(posedge clk);
      end
      check_waits();
      $display("METRIC crd_arb_limit_cases capped_cycles=%0d grants_beside_rows=%0d", capped_cycles,
               capped_grants);
      if (capped_cycles == 0 || capped_grants == 0)
        fail("the limit never held a burst back or never let one pass beside forward rows");
      test_verdict(test_name, BUILD, seed, errors, $sformatf("cycles=%0d", LIMIT_CYCLES));
      limit_test = 0;
      fwd_rows = 0;
    end

    $display("%0d passed, %0d failed, %0d known", tests_passed, tests_failed, tests_known);
    if (tests_known > 0) $display("known issues failing:%s", known_text);
    if (tests_failed > 0 || tests_passed + tests_known == 0)
      $fatal(1, "control read arbiter test failed");
    $finish;
  end

endmodule
