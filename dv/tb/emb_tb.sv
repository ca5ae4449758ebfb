`timescale 1ns / 100ps

module emb_tb;
  import emb_dpi_pkg::*;
`include "emb_defs.vh"

  // CLOCK, RESET, CYCLE COUNT
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint max_cycles;
  longint release_cycle;
  string  test_name;
  int     seed;

  always #1.25 clk = ~clk;

  // KNOBS
  int cfg_lat_min = 5;
  int cfg_lat_max = 40;
  int cfg_r_stall = 0;
  int cfg_ar_bp = 0;
  int cfg_aw_bp = 0;
  int cfg_w_bp = 0;
  int cfg_interleave = 30;
  int cfg_tready = 100;
  int cfg_err_port = 0;
  int cfg_err_burst = 0;
  int cfg_err_beat = 0;
  int cfg_err_resp = 2;
  int cfg_wr_apply_gap = 0;
  int cfg_ar_hold_len = 0;
  int cfg_ar_hold_gap = 0;

  // DUT PORTS
  wire [NUM_PORTS*AXI_ID_W-1:0]  m_axi_awid;
  wire [NUM_PORTS*ADDR_W-1:0]    m_axi_awaddr;
  wire [NUM_PORTS*AXI_LEN_W-1:0] m_axi_awlen;
  wire [NUM_PORTS*3-1:0]         m_axi_awsize;
  wire [NUM_PORTS*2-1:0]         m_axi_awburst;
  wire [NUM_PORTS-1:0]           m_axi_awlock;
  wire [NUM_PORTS*4-1:0]         m_axi_awcache;
  wire [NUM_PORTS*3-1:0]         m_axi_awprot;
  wire [NUM_PORTS*4-1:0]         m_axi_awqos;
  wire [NUM_PORTS-1:0]           m_axi_awvalid;
  wire [NUM_PORTS-1:0]           m_axi_awready;
  wire [NUM_PORTS*DATA_W-1:0]    m_axi_wdata;
  wire [NUM_PORTS*STRB_W-1:0]    m_axi_wstrb;
  wire [NUM_PORTS-1:0]           m_axi_wlast;
  wire [NUM_PORTS-1:0]           m_axi_wvalid;
  wire [NUM_PORTS-1:0]           m_axi_wready;
  wire [NUM_PORTS*AXI_ID_W-1:0]  m_axi_bid;
  wire [NUM_PORTS*2-1:0]         m_axi_bresp;
  wire [NUM_PORTS-1:0]           m_axi_bvalid;
  wire [NUM_PORTS-1:0]           m_axi_bready;
  wire [NUM_PORTS*AXI_ID_W-1:0]  m_axi_arid;
  wire [NUM_PORTS*ADDR_W-1:0]    m_axi_araddr;
  wire [NUM_PORTS*AXI_LEN_W-1:0] m_axi_arlen;
  wire [NUM_PORTS*3-1:0]         m_axi_arsize;
  wire [NUM_PORTS*2-1:0]         m_axi_arburst;
  wire [NUM_PORTS-1:0]           m_axi_arlock;
  wire [NUM_PORTS*4-1:0]         m_axi_arcache;
  wire [NUM_PORTS*3-1:0]         m_axi_arprot;
  wire [NUM_PORTS*4-1:0]         m_axi_arqos;
  wire [NUM_PORTS-1:0]           m_axi_arvalid;
  wire [NUM_PORTS-1:0]           m_axi_arready;
  wire [NUM_PORTS*AXI_ID_W-1:0]  m_axi_rid;
  wire [NUM_PORTS*DATA_W-1:0]    m_axi_rdata;
  wire [NUM_PORTS*2-1:0]         m_axi_rresp;
  wire [NUM_PORTS-1:0]           m_axi_rlast;
  wire [NUM_PORTS-1:0]           m_axi_rvalid;
  wire [NUM_PORTS-1:0]           m_axi_rready;
  wire [STREAM_W-1:0]            m_axis_tdata;
  wire [STREAM_KEEP_W-1:0]       m_axis_tkeep;
  wire                           m_axis_tlast;
  wire [TID_W-1:0]               m_axis_tid;
  wire [TUSER_W-1:0]             m_axis_tuser;
  wire                           m_axis_tvalid;
  wire                           m_axis_tready;
  wire                           irq;

  emb_apb_drv apb (.clk(clk));

  emb_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_paddr(apb.paddr),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite(apb.pwrite),
      .s_apb_pwdata(apb.pwdata),
      .s_apb_pstrb(apb.pstrb),
      .s_apb_pprot(apb.pprot),
      .s_apb_prdata(apb.prdata),
      .s_apb_pready(apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .irq(irq)
  );

  // MEMORY PORTS
  longint row_beats [NUM_PORTS];
  longint ctrl_beats[NUM_PORTS];
  int     outstanding[NUM_PORTS];
  longint range_ars[NUM_PORTS];
  longint watch_cycle[NUM_PORTS];
  longint ar_held[NUM_PORTS];
  longint ar_holds_met[NUM_PORTS];
  longint ar_range_lo = 0;
  longint ar_range_hi = 0;
  longint r_watch_addr = -1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mem
    emb_axi_mem #(
        .PORT(p),
        .DATA_W(DATA_W)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .lat_min(cfg_lat_min),
        .lat_max(cfg_lat_max),
        .r_stall_pct(cfg_r_stall),
        .ar_bp_pct(cfg_ar_bp),
        .aw_bp_pct(cfg_aw_bp),
        .w_bp_pct(cfg_w_bp),
        .interleave_pct(cfg_interleave),
        .err_burst(cfg_err_port == p ? cfg_err_burst : 0),
        .err_beat(cfg_err_beat),
        .err_resp(cfg_err_resp),
        .wr_apply_gap(cfg_wr_apply_gap),
        .ar_hold_len(cfg_ar_hold_len),
        .ar_hold_gap(cfg_ar_hold_gap),
        .arid(m_axi_arid[p*AXI_ID_W+:AXI_ID_W]),
        .araddr(m_axi_araddr[p*ADDR_W+:ADDR_W]),
        .arlen(m_axi_arlen[p*AXI_LEN_W+:AXI_LEN_W]),
        .arsize(m_axi_arsize[p*3+:3]),
        .arburst(m_axi_arburst[p*2+:2]),
        .arvalid(m_axi_arvalid[p]),
        .arready(m_axi_arready[p]),
        .rid(m_axi_rid[p*AXI_ID_W+:AXI_ID_W]),
        .rdata(m_axi_rdata[p*DATA_W+:DATA_W]),
        .rresp(m_axi_rresp[p*2+:2]),
        .rlast(m_axi_rlast[p]),
        .rvalid(m_axi_rvalid[p]),
        .rready(m_axi_rready[p]),
        .awid(m_axi_awid[p*AXI_ID_W+:AXI_ID_W]),
        .awaddr(m_axi_awaddr[p*ADDR_W+:ADDR_W]),
        .awlen(m_axi_awlen[p*AXI_LEN_W+:AXI_LEN_W]),
        .awvalid(m_axi_awvalid[p]),
        .awready(m_axi_awready[p]),
        .wdata(m_axi_wdata[p*DATA_W+:DATA_W]),
        .wstrb(m_axi_wstrb[p*STRB_W+:STRB_W]),
        .wlast(m_axi_wlast[p]),
        .wvalid(m_axi_wvalid[p]),
        .wready(m_axi_wready[p]),
        .bid(m_axi_bid[p*AXI_ID_W+:AXI_ID_W]),
        .bresp(m_axi_bresp[p*2+:2]),
        .bvalid(m_axi_bvalid[p]),
        .bready(m_axi_bready[p]),
        .row_beats(row_beats[p]),
        .ctrl_beats(ctrl_beats[p]),
        .outstanding(outstanding[p]),
        .range_lo(ar_range_lo),
        .range_hi(ar_range_hi),
        .range_ars(range_ars[p]),
        .watch_addr(p == 0 ? r_watch_addr : -1),
        .watch_cycle(watch_cycle[p]),
        .ar_held(ar_held[p]),
        .ar_holds_met(ar_holds_met[p])
    );
  end

  // STREAM SINK
  longint stream_beats;
  longint stream_bags;

  emb_axis_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .ready_pct(cfg_tready),
      .tdata(m_axis_tdata),
      .tkeep(m_axis_tkeep),
      .tlast(m_axis_tlast),
      .tid(m_axis_tid),
      .tuser(m_axis_tuser),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .beats(stream_beats),
      .bags(stream_bags)
  );

  // TLAST HANDSHAKES
  longint tlast_cycle = -1;
  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tlast === 1'b1)
      tlast_cycle <= cycle;
  end

  // PROTOCOL CHECKS
  emb_tb_checks #(
      .NUM_PORTS(NUM_PORTS),
      .DATA_W(DATA_W)
  ) u_checks (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock(m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awqos(m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock(m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arqos(m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rready(m_axi_rready),
      .psel(apb.psel),
      .penable(apb.penable),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .tdata(m_axis_tdata),
      .tkeep(m_axis_tkeep),
      .tlast(m_axis_tlast),
      .tid(m_axis_tid),
      .tuser(m_axis_tuser),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .irq(irq)
  );

  // INTERRUPT MONITOR
  int int_enable_mirror = 0;
  always @(posedge clk) begin
    if (rst_n && int_enable_mirror == 0 && irq === 1'b1) begin
      emb_fail("irq is high while INT_ENABLE is zero");
    end
  end

  // WATCHDOG
  longint pready_cycles = 0;
  longint last_pready = -1;
  always @(posedge clk) begin
    if (apb.pready === 1'b1) begin
      pready_cycles <= pready_cycles + 1;
      last_pready <= cycle;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    emb_cycle_set(cycle);
    if (cycle % 50000 == 0 && cycle != 0 && apb.debug)
      $display("[%0d] heartbeat: %0d jobs pending, %0d done, %0d stream bags, apb busy %0d psel %b pready %b",
               cycle, emb_jobs_pending(), emb_jobs_done(), emb_stream_bags(), apb.busy, apb.psel, apb.pready);
    if (cycle == max_cycles) begin
      $display("FAIL test=%s seed=%0d build=%s: watchdog, no progress after %0d cycles (%0d jobs pending, APB %s 0x%04h, pready seen on %0d cycles, last at %0d)",
               test_name, seed, EMB_BUILD_SMALL ? "small" : "large", cycle, emb_jobs_pending(),
               apb.busy ? "waiting at" : "idle, last", apb.paddr, pready_cycles, last_pready);
      $finish;
    end
  end

  // REGISTER ACCESS
  function automatic int ring_reg(input int ring, input int offset);
    return 'h100 + 'h40 * ring + offset;
  endfunction

  function automatic int table_reg(input int tbl, input int word);
    return 'h1000 + 'h20 * tbl + 4 * word;
  endfunction

  task automatic fail(input string msg);
    emb_fail(msg);
  endtask

  // Tagged failures, named by known-issue entries
  task automatic fail_metric(input string name, input string msg);
    emb_fail($sformatf("[metric %s] %s", name, msg));
  endtask

  task automatic fail_unreached(input string name, input string msg);
    emb_fail($sformatf("[unreached %s] %s", name, msg));
  endtask

  task automatic wr(input int addr, input int data);
    bit err;
    apb.write(addr, data, err);
    if (err) fail($sformatf("APB write 0x%04h = 0x%08h got PSLVERR", addr, data));
    if (addr == 'h1C) begin
      // irq may follow INT_ENABLE one cycle late, so the monitor learns a clear late
      if (data != 0) int_enable_mirror = data;
      else fork
        begin
          repeat (2) @(posedge clk);
          int_enable_mirror = 0;
        end
      join_none
    end
  endtask

  task automatic wr_refused(input int addr, input int data);
    bit err;
    apb.write(addr, data, err);
    if (!err) fail($sformatf("APB write 0x%04h = 0x%08h was accepted, PSLVERR expected", addr, data));
  endtask

  task automatic rd(input int addr, output int data);
    bit err;
    apb.read(addr, data, err);
    if (err) fail($sformatf("APB read 0x%04h got PSLVERR", addr));
  endtask

  // TABLES, RINGS, COMMITS
  task automatic table_write(input int t);
    for (int w = 0; w < 6; w++) wr(table_reg(t, w), emb_tbl_word(t, w));
  endtask

  task automatic table_cfg(input int t, input int fmt, input int dim, input int rows,
                           input int stride, input int scale, input int policy, input int mix);
    void'(emb_tbl_prepare(t, fmt, dim, rows, stride, scale, policy, 0, mix));
    table_write(t);
  endtask

  task automatic commit();
    int epoch_before, epoch_now;
    longint start;
    rd('h010, epoch_before);
    wr('h00C, 1);
    start = cycle;
    do begin
      rd('h010, epoch_now);
      if (cycle - start > 200000) begin
        fail("commit did not apply within 200,000 cycles");
        return;
      end
    end while (epoch_now == epoch_before);
  endtask

  task automatic ring_cfg(input int r, input int size_log2, input int weight);
    emb_ring_prepare(r, size_log2);
    for (int w = 0; w < 5; w++) wr(ring_reg(r, 4 * w), emb_ring_word(r, w));
    wr(ring_reg(r, 'h20), 1 | (weight << 8));
  endtask

  task automatic doorbell(input int r);
    wr(ring_reg(r, 'h14), emb_ring_pi(r));
  endtask

  task automatic submit_only(input int r, output int k);
    while (emb_ring_space(r) <= 0) repeat (20) @(posedge clk);
    k = emb_js_submit(r);
  endtask

  task automatic submit(input int r);
    int k;
    submit_only(r, k);
    doorbell(r);
  endtask

  task automatic wait_done(input longint limit);
    longint start = cycle;
    while (emb_jobs_pending() != 0) begin
      repeat (16) @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d jobs still pending after %0d cycles", emb_jobs_pending(), limit));
        return;
      end
    end
  endtask

  task automatic drain_errlog();
    int level, d0, d1, d2, d3;
    rd('h020, level);
    for (int i = 0; i < level; i++) begin
      rd('h028, d0);
      rd('h02C, d1);
      rd('h030, d2);
      rd('h034, d3);
      wr('h038, 1);
      emb_errrec(d0, d1, d2, d3);
    end
  endtask

  bit errlog_poll = 1'b1;
  task automatic errlog_poller();
    forever begin
      repeat (1500) @(posedge clk);
      if (errlog_poll && rst_n) drain_errlog();
    end
  endtask

  task automatic reset_engine(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  task automatic wait_init();
    int status;
    rd('h008, status);
    if (!status[0]) fail("STATUS.init_done is clear after the first access");
  endtask

  task automatic set_fast();
    cfg_lat_min = 5;
    cfg_lat_max = 40;
    cfg_r_stall = 10;
    cfg_ar_bp = 10;
    cfg_aw_bp = 10;
    cfg_w_bp = 20;
    cfg_interleave = 50;
    cfg_tready = 60;
  endtask

`include "emb_tests.svh"
`include "emb_bwd_tests.svh"
`include "emb_rc_tests.svh"
`include "emb_cov_tests.svh"
`include "emb_csr_tests.svh"
`include "emb_ar_tests.svh"
`include "emb_order_tests.svh"
`include "emb_rc_write_tests.svh"
`include "emb_deq_tests.svh"
`ifdef EMB_COVERAGE
`include "emb_cov.svh"
`endif

  // TEST SELECTION
  initial begin
    int fails, overflow;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    emb_model_init(EMB_BUILD_SMALL, seed);
    emb_bwd_enable(1);
    apb.idle();
    apb.busy = 1'b0;
    apb.debug = $test$plusargs("debug");
    apb.gap = plusarg_int("apb_gap", 0);
    apb.gap_max = plusarg_int("apb_gap_max", 0);
    // The reset falls after time zero so that it is an edge for every asynchronous reset.
    #0.5;
    reset_engine(20);
    repeat (plusarg_int("init_wait", 1100)) @(posedge clk);
    wait_init();
    fork
      errlog_poller();
    join_none
    case (test_name)
      "smoke": test_smoke();
      "regs": test_regs();
      "formats": test_formats();
      "corners": test_corners();
      "rings": test_rings();
      "commit": test_commit();
      "reset": test_reset();
      "throughput": test_throughput();
      "commit_pending_pslverr": test_commit_pending_pslverr();
      "commit_swap": test_commit_swap();
      "commit_abort_reuse": test_commit_abort_reuse();
      "commit_long_job": test_commit_long_job();
      "rings_tag_release": test_rings_tag_release();
      "rings_two_stream": test_rings_two_stream();
      "rings_ci_write": test_rings_ci_write();
      "rings_reset_state": test_rings_reset_state();
      "rings_stop_commit": test_rings_stop_commit();
      "corner_read_error": test_corner_read_error();
      "errlog_fetch_error": test_errlog_fetch_error();
      "bwd_sgd_formats": test_bwd_formats(0);
      "bwd_adagrad_formats": test_bwd_formats(1);
      "bwd_segments": test_bwd_segments();
      "bwd_scaling": test_bwd_scaling();
      "bwd_dispatch_checks": test_bwd_dispatch_checks();
      "bwd_read_error": test_bwd_read_error();
      "bwd_index_policy": test_bwd_index_policy();
      "bwd_grad_error": test_bwd_grad_error();
      "bwd_write_error": test_bwd_write_error();
      "bwd_abort": test_bwd_abort();
      "bwd_fences": test_bwd_fences();
      "bwd_fwd_barrier": test_bwd_fwd_barrier();
      "bwd_fwd_nobarrier": test_bwd_fwd_nobarrier();
      "bwd_fwd_nobarrier_slow": test_bwd_fwd_nobarrier_slow();
      "bwd_read_error_release": test_bwd_read_error_release();
      "bwd_b2_slow_fill": test_bwd_b2_slow_fill();
      "bwd_r1_slow_write": test_bwd_r1_slow_write();
      "bwd_beside_fwd": test_bwd_beside_fwd();
      "bwd_least_share": test_bwd_least_share();
      "bwd_throughput": test_bwd_throughput();
      "fwd_one_row": test_fwd_one_row();
      "fwd_page_cross": test_fwd_page_cross();
      "fwd_mixed_len": test_fwd_mixed_len();
      "fwd_b2b_rings": test_fwd_b2b_rings();
      "fwd_wsum_int64": test_fwd_wsum_int64();
      "fwd_oor_pair": test_fwd_oor_pair();
      "fwd_abort_pair": test_fwd_abort_pair();
      "fwd_cut_write_errors": test_fwd_cut_write_errors();
      "latency": test_latency();
      "rc_hot": test_rc_hot();
      "rc_merge": test_rc_merge();
      "rc_class": test_rc_class();
      "rc_class_inflight": test_rc_class_inflight();
      "rc_swap": test_rc_swap();
      "rc_read_error": test_rc_read_error();
      "rc_abort_reuse": test_rc_abort_reuse();
      "rc_cancel_merge": test_rc_cancel_merge();
      "cov_fault_errors": test_cov_fault_errors();
      "cov_classes": test_cov_classes();
      "cov_ring_stops": test_cov_ring_stops();
      "cov_errlog_overflow": test_cov_errlog_overflow();
      "cov_bwd_chains": test_cov_bwd_chains();
      "cov_bwd_repeat": test_cov_bwd_repeat();
      "cov_bwd_modes": test_cov_bwd_modes();
      "cov_read_ids": test_cov_read_ids();
      "cov_no_bags": test_cov_no_bags();
      "cov_offs_cut": test_cov_offs_cut();
      "reset_sweep": test_reset_sweep();
      "reset_apb_write": test_reset_apb_write();
      "rc_ar_hold": test_rc_ar_hold();
      "rc_abort_ar_hold": test_rc_abort_ar_hold();
      "bwd_fwd_ar_hold": test_bwd_fwd_ar_hold();
      "commit_ar_hold": test_commit_ar_hold();
      "rings_stop_order": test_rings_stop_order();
      "rings_stop_idle": test_rings_stop_idle();
      "rings_stop_writes": test_rings_stop_writes();
      "rings_disable_inflight": test_rings_disable_inflight();
      "rings_base_refetch": test_rings_base_refetch();
      "rings_cpl_move": test_rings_cpl_move();
      "rings_fetch_order": test_rings_fetch_order();
      "int_causes": test_int_causes();
      "errlog_cpl_write": test_errlog_cpl_write();
      "errlog_cpl_fail_irq": test_errlog_cpl_fail_irq();
      "rings_shared_cpl": test_rings_shared_cpl();
      "fwd_mem_bag_order": test_fwd_mem_bag_order();
      "rc_write_mem_out": test_rc_write_mem_out();
      "rc_write_wide_bag": test_rc_write_wide_bag();
      "rc_write_alias_bwd": test_rc_write_alias_bwd();
      "rc_write_state_alias": test_rc_write_state_alias();
      "rc_write_cpl_record": test_rc_write_cpl_record();
      "deq_slow_fast_mix": test_deq_slow_fast_mix();
      "rc_write_random": test_rc_write_random();
      "rc_write_bwd_race": test_rc_write_bwd_race();
      "rc_write_state_race": test_rc_write_state_race();
      default: fail({"unknown test ", test_name});
    endcase
    errlog_poll = 1'b0;
    repeat (100) @(posedge clk);
    drain_errlog();
    rd('h024, overflow);
    if (overflow != 0) fail($sformatf("error log dropped %0d records", overflow));
    begin
      int status, seq, epoch, oldest;
      rd('h03C, seq);
      if (seq != emb_stream_bags())
        fail($sformatf("STREAM_SEQ reads %0d, %0d bags were seen", seq, emb_stream_bags()));
      if (emb_jobs_pending() == 0) begin
        rd('h008, status);
        rd('h010, epoch);
        rd('h014, oldest);
        if (!status[2]) fail("STATUS.idle clear with every job completed");
        if (oldest != epoch) fail($sformatf("OLDEST_EPOCH %0d, EPOCH %0d with no job in flight", oldest, epoch));
      end
    end
    fails = emb_final_check();
    if (fails == 0)
      $display("PASS test=%s seed=%0d build=%s cycles=%0d jobs=%0d bags=%0d", test_name, seed,
               EMB_BUILD_SMALL ? "small" : "large", cycle, emb_jobs_done(), emb_stream_bags());
    else
      $display("FAIL test=%s seed=%0d build=%s: %0d errors, first: %s", test_name, seed,
               EMB_BUILD_SMALL ? "small" : "large", fails, emb_first_msg());
    $finish;
  end

endmodule
