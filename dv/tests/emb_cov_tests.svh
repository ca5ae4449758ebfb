  // ERRORS ON A FAULT-POLICY TABLE
  // Control read, write, offset and command fetch errors fault the job whatever the policy, and
  // here they meet a table whose policy is fault.
  task automatic test_cov_fault_errors();
    int k, status;
    longint addr;
    set_fast();
    table_cfg(0, FMT_FP32, 64, 1000, 0, 0, 1, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 4, 1);
    commit();

    // control reads
    js_basic(0, 3, 4, 4);
    submit_only(0, k);
    addr = emb_job_field(0, k, "idx") + 4 * 5;
    emb_mem_err_rule(addr, addr + 4, 2, 0);
    doorbell(0);
    js_basic(0, 3, 4, 4);
    submit_only(0, k);
    addr = emb_job_field(0, k, "offs") + 4 * 2;
    emb_mem_err_rule(addr, addr + 4, 3, 0);
    doorbell(0);
    wait_done(100000);

    // one bag's write
    js_basic(0, 4, 2, 4);
    emb_js_set("mem", 1);
    emb_js_set("ostride", 4096);
    submit_only(0, k);
    addr = emb_job_field(0, k, "out") + 2 * 4096;
    emb_mem_err_rule(addr, addr + 64, 2, 1);
    doorbell(0);
    wait_done(100000);

    // offsets
    js_basic(0, 5, 2, 4);
    emb_js_set("bad_offsets", 3);
    submit(0);
    js_basic(0, 5, 2, 4);
    emb_js_set("idx64", 1);
    emb_js_set("big_offset", 2);
    submit(0);
    wait_done(100000);

    // command fetch
    js_basic(0, 2, 2, 2);
    submit_only(1, k);
    addr = emb_cmd_addr(1, k);
    emb_mem_err_rule(addr, addr + 64, 2, 0);
    emb_expect_rec(7, 1, k);
    doorbell(1);
    wait_int(9, 20000);
    rd(ring_reg(1, 'h2C), status);
    if (status[2:0] != 3'b101)
      fail($sformatf("RSTATUS 0x%0h after a command fetch error, stopped and fetch_error expected", status));
    drain_errlog();
    emb_mem_err_clear();
    wr('h018, 1 << 9);
    wr(ring_reg(1, 'h28), 4);
    wait_done(50000);
  endtask

  // CACHE OUTCOMES IN EVERY CLASS
  // Table c is FP32 of dimension 64 in class c, one line per row. Row 77 is read by every bag
  // while its slow first fill fails on its third beat, then rows 0 to 15 are read three times,
  // and last every class mask is cleared so that every lookup of a new row bypasses.
  task automatic test_cov_classes();
    longint row;
    int k, beat_bytes = DATA_W / 8;
    set_fast();
    cfg_r_stall = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      void'(emb_tbl_prepare(c, FMT_FP32, 64, 1024, 0, 0, 0, c, 0));
      table_write(c);
    end
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();

    for (int c = 0; c < NUM_CLASSES; c++) begin
      row = emb_row_addr(c, 77);
      emb_mem_lat_rule(row, row + 256, 400, 500);
      emb_mem_err_once(row + 2 * beat_bytes, row + 2 * beat_bytes + 1, 2, 1);
      js_basic(c, 12, 4, 4);
      for (int b = 0; b < 12; b++) emb_js_force(4 * b, 77);
      submit_only(0, k);
      js_basic(c, 1, 48, 48);
      for (int p = 0; p < 48; p += 6) emb_js_force(p, 77);
      submit_only(1, k);
      doorbell(0);
      doorbell(1);
      wait_done(100000);
      if (emb_mem_err_once_left() != 0) fail($sformatf("row 77 of table %0d was never read with its error armed", c));
      emb_mem_lat_clear();

      for (int pass = 0; pass < 3; pass++) begin
        js_basic(c, 4, 4, 4);
        emb_js_set("idx_lo", 0);
        emb_js_set("idx_hi", 16);
        submit(0);
        wait_done(100000);
      end
    end

    // rows not read before, so that none of them hits a line of its own
    for (int c = 0; c < NUM_CLASSES; c++) wr('h080 + 4 * c, 0);
    commit();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      js_basic(c, 2, 4, 4);
      emb_js_set("idx_lo", 200);
      emb_js_set("idx_hi", 216);
      submit(0);
    end
    wait_done(100000);
    for (int c = 0; c < NUM_CLASSES; c++) wr('h080 + 4 * c, 'hFF);
    commit();
  endtask

  // DRAIN AND ABORT IN EVERY PHASE OF A JOB
  // One slow stage holds ring 0's job in the phase under test when the command is written: the
  // command read, the index reads, the row reads, or the stream with TREADY low.
  task automatic cov_stop_case(input bit abort, input int phase, input longint table_base);
    int k, status;
    longint lo, hi;
    int wait_cycles[4] = '{150, 400, 700, 1500};
    js_basic(0, 3, 4, 4);
    submit_only(0, k);
    case (phase)
      0: lo = emb_cmd_addr(0, k);
      1: lo = emb_job_field(0, k, "idx");
      default: lo = table_base;
    endcase
    hi = phase == 2 ? table_base + 4096 * 128 + 4096 : lo + 4096;
    if (phase < 3) emb_mem_lat_rule(lo, hi, 1500, 1800);
    else cfg_tready = 0;
    doorbell(0);
    repeat (wait_cycles[phase]) @(posedge clk);
    if (abort) emb_ring_abort_ok(0, 1);
    wr(ring_reg(0, 'h28), abort ? 2 : 1);
    rd(ring_reg(0, 'h2C), status);
    if (!status[0]) fail($sformatf("RSTATUS.stopped clear right after a %s in phase %0d", abort ? "abort" : "drain", phase));
    cfg_tready = 100;
    wait_int(16, 50000);
    wr('h018, 1 << 16);
    emb_mem_lat_clear();
    wr(ring_reg(0, 'h28), 4);
    wait_done(100000);
    emb_ring_abort_ok(0, 0);
  endtask

  task automatic test_cov_ring_stops();
    longint base;
    set_fast();
    cfg_tready = 100;
    base = emb_tbl_prepare(0, FMT_FP16, 64, 4096, 0, 0, 0, 0, 0);
    table_write(0);
    ring_cfg(0, 5, 1);
    commit();
    for (int abort = 0; abort < 2; abort++)
      for (int phase = 0; phase < 4; phase++) cov_stop_case(abort, phase, base);
  endtask

  // ERROR LOG OVERFLOW
  // With the log left undrained, jobs of out-of-range indices under the zero policy log more
  // records than it holds. The model is told how many ERR_OVF counted as dropped.
  task automatic test_cov_errlog_overflow();
    int level, dropped, status;
    errlog_poll = 1'b0;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 6, 1);
    commit();
    repeat (2000) @(posedge clk);
    drain_errlog();
    for (int i = 0; i < 4; i++) begin
      js_basic(0, 8, 4, 4);
      emb_js_set("oor_pct", 100);
      submit(0);
    end
    wait_done(100000);
    repeat (200) @(posedge clk);
    rd('h020, level);
    rd('h024, dropped);
    rd('h018, status);
    if (level != ERRLOG_DEPTH) fail($sformatf("ERR_LEVEL reads %0d after an overflow, %0d expected", level, ERRLOG_DEPTH));
    if (dropped == 0) fail("ERR_OVF reads 0 after more records than the log holds");
    if (!status[25]) fail($sformatf("INT_STATUS 0x%08h without the log overflow bit", status));
    emb_errlog_dropped(dropped);
    wr('h024, 0);
    wr('h018, 3 << 24);
    drain_errlog();
    errlog_poll = 1'b1;
  endtask

  // THREE SEGMENTS UNDER SLOW WRITES
  // Rows 0 to 14 sit in three consecutive segments of a dimension-1,024 table, whose segments
  // hold 16 rows, and the table's writes are slow.
  task automatic test_cov_bwd_chains();
    int k, segs;
    longint base;
    emb_bwd_enable(1);
    set_fast();
    base = emb_tbl_prepare(3, FMT_FP32, 1024, 64, 0, 0, 0, 0, 0);
    table_write(3);
    ring_cfg(0, 5, 1);
    commit();
    emb_mem_wlat_rule(base, base + 64 * 4096 + 4096, 300, 400);
    for (int opt = 0; opt < 2; opt++) begin
      js_basic(3, 12, 4, 4);
      emb_js_set("op", 2);
      emb_js_set("opt", opt);
      for (int i = 0; i < 16; i++) emb_js_force(i, i);
      emb_js_force(16, 40);
      for (int i = 0; i < 15; i++) emb_js_force(17 + i, i);
      emb_js_force(32, 50);
      for (int i = 0; i < 15; i++) emb_js_force(33 + i, i);
      submit_only(0, k);
      doorbell(0);
      wait_done(200000);
      segs = emb_bwd_segments(0, k);
      if (segs != 3) fail($sformatf("chain job planned as %0d segments, 3 expected", segs));
    end
    emb_mem_lat_clear();
  endtask

  // ROWS OF BACK-TO-BACK JOBS
  // Three backward jobs update rows 0 to 7 of one table while its writes take 1,500 cycles, so
  // the second and third updates of a row are admitted before the first has its response.
  task automatic test_cov_bwd_repeat();
    int k;
    longint base;
    emb_bwd_enable(1);
    set_fast();
    base = emb_tbl_prepare(2, FMT_FP32, 64, 256, 0, 0, 0, 0, 0);
    table_write(2);
    ring_cfg(0, 5, 1);
    commit();
    emb_mem_wlat_rule(base, base + 256 * 256 + 4096, 1500, 1800);
    for (int opt = 0; opt < 2; opt++) begin
      for (int job = 0; job < 3; job++) begin
        js_basic(2, 2, 4, 4);
        emb_js_set("op", 2);
        emb_js_set("opt", opt);
        for (int i = 0; i < 8; i++) emb_js_force(i, i);
        submit_only(0, k);
      end
      doorbell(0);
      wait_done(200000);
    end
    emb_mem_lat_clear();
  endtask

  // BACKWARD POOLING MODES
  // Every optimizer, row format and pooling mode of a backward job.
  task automatic test_cov_bwd_modes();
    int fmts[3] = '{FMT_FP32, FMT_FP16, FMT_BF16};
    emb_bwd_enable(1);
    set_fast();
    for (int f = 0; f < 3; f++) bwd_table(f, fmts[f], 64, 400, 0);
    ring_cfg(0, 5, 1);
    commit();
    for (int opt = 0; opt < 2; opt++)
      for (int f = 0; f < 3; f++)
        for (int pool = 0; pool < 3; pool++) begin
          js_bwd(f, 4, 1, 6, opt);
          emb_js_set("pool", pool);
          emb_js_set("wflag", pool == POOL_WSUM);
          emb_js_set("idx_hi", 60);
          emb_js_set("repeat_pct", 30);
          submit(0);
        end
    wait_done(300000);
  endtask

  // READ IDS EXHAUSTED
  // One-beat rows of a class that allocates no way are read past the cache, and their reads take
  // 2,000 cycles. Bags of 64 rows are needed because a slice holds eight open bags, and eight
  // bags of 16 rows stay under the 192 row read IDs of port 0.
  task automatic test_cov_read_ids();
    longint base;
    set_fast();
    base = emb_tbl_prepare(0, FMT_FP32, 4, 60000, 16, 0, 0, 1, 0);
    table_write(0);
    wr('h080 + 4, 0);
    ring_cfg(0, 6, 1);
    commit();
    emb_mem_lat_rule(base, base + 60000 * 16 + 4096, 2000, 2200);
    for (int job = 0; job < 4; job++) begin
      js_basic(0, 16, 64, 64);
      submit(0);
    end
    wait_done(200000);
    emb_mem_lat_clear();
    wr('h080 + 4, 'hFF);
    commit();
  endtask

  // JOB WITHOUT BAGS AND A READ OF CMD
  // A forward job of no bags completes with OK and 0 bags, and a read of the write-only CMD
  // register returns zero.
  task automatic test_cov_no_bags();
    int k, value;
    set_fast();
    table_cfg(0, FMT_FP32, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 5, 1);
    commit();
    js_basic(0, 0, 1, 1);
    submit_only(0, k);
    doorbell(0);
    wait_done(20000);
    rd(ring_reg(0, 'h28), value);
    if (value != 0) fail($sformatf("CMD of ring 0 reads 0x%08h, zero expected", value));
    js_basic(0, 3, 2, 4);
    submit(0);
    wait_done(20000);
  endtask

  // CUT JOB AHEAD OF THE OFFSET READER
  // The first job of each round gets offsets that return only after 3,000 cycles, so the offset
  // reader stays on it while three later jobs of the ring are dispatched behind it. The ring is
  // then aborted, and the reader must come to at least one of them already cut.
  longint offs_cut_idle;
  bit     offs_cut_run;

  task automatic offs_cut_monitor();
`ifdef EMB_NETLIST_IDX
    // A synthesized emb_idx keeps none of these signals, so the test fails instead of counting.
    fail("cov_offs_cut reads signals inside emb_idx, which is taken from its netlist");
`else
    while (offs_cut_run) begin
      @(posedge clk);
      if (dut.u_idx.u_offs.er_state == dut.u_idx.u_offs.ER_IDLE && dut.u_idx.u_offs.er_cut &&
          dut.u_idx.u_offs.job_live[dut.u_idx.u_offs.er_ctx] &&
          !dut.u_idx.u_offs.job_er_done[dut.u_idx.u_offs.er_ctx] &&
          !dut.u_idx.u_offs.er_done_pulse && dut.u_idx.u_offs.er_nbags != 0)
        offs_cut_idle++;
    end
`endif
  endtask

  task automatic test_cov_offs_cut();
    int k, first, last, beat_bytes = DATA_W / 8;
    longint offs;
    set_fast();
    table_cfg(0, FMT_FP32, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 5, 1);
    commit();
    offs_cut_idle = 0;
    offs_cut_run = 1'b1;
    fork
      offs_cut_monitor();
    join_none

    for (int round = 0; round < 2; round++) begin
      longint seen = offs_cut_idle;

      // slow offsets, then three jobs behind them
      js_basic(0, 8, 2, 6);
      emb_js_set("idx64", round);
      submit_only(0, first);
      offs = emb_job_field(0, first, "offs");
      emb_mem_lat_rule(offs / beat_bytes * beat_bytes, offs + 8 * 9, 3000, 3500);
      for (int i = 0; i < 3; i++) begin
        js_basic(0, 4 + 4 * i, 2, 6);
        emb_js_set("pool", emb_rand(4));
        emb_js_set("wflag", 1);
        submit_only(0, last);
      end
      doorbell(0);
      wait_ci(0, last + 1);

      // abort with every job dispatched
      emb_ring_abort_ok(0, 1);
      wr(ring_reg(0, 'h28), 2);
      wait_int(16, 50000);
      wr('h018, 1 << 16);
      wait_records(0);
      for (k = first + 1; k <= last; k++) expect_status(0, k, ST_ABORTED, "job behind the slow offsets");
      emb_mem_lat_clear();
      wr(ring_reg(0, 'h28), 4);
      wait_done(100000);
      emb_ring_abort_ok(0, 0);
      $display("round %0d: %0d cycles with the offset reader idle on a cut job with bags", round,
               offs_cut_idle - seen);
      if (offs_cut_idle == seen) fail($sformatf("round %0d: the offset reader never met a cut job", round));

      // a job after RESUME
      js_basic(0, 3, 2, 4);
      submit_only(0, k);
      doorbell(0);
      wait_done(50000);
      expect_status(0, k, ST_OK, "job after RESUME");
    end
    offs_cut_run = 1'b0;
    $display("METRIC cov_offs_cut_idle_cycles %0d none", offs_cut_idle);
  endtask
