  // BACKWARD STEPS
  task automatic js_bwd(input int tbl, input int nbags, input int len_min, input int len_max,
                        input int opt);
    js_basic(tbl, nbags, len_min, len_max);
    emb_js_set("op", 2);
    emb_js_set("opt", opt);
  endtask

  task automatic submit_k(input int r, output int k);
    submit_only(r, k);
    doorbell(r);
  endtask

  function automatic bit job_done(input int r, input int k);
    return emb_rec_field(r, k, "status") >= 0;
  endfunction

  task automatic wait_job(input int r, input int k, input longint limit);
    longint start = cycle;
    while (!job_done(r, k)) begin
      repeat (16) @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("ring %0d cmd %0d not complete after %0d cycles", r, k, limit));
        return;
      end
    end
  endtask

  task automatic expect_status(input int r, input int k, input int status, input string label);
    longint seen = emb_rec_field(r, k, "status");
    if (seen != status)
      fail($sformatf("%s: ring %0d cmd %0d completed with status %0d, expected %0d", label, r, k,
                     seen, status));
  endtask

  task automatic bwd_table(input int t, input int fmt, input int dim, input int rows,
                           input int policy);
    void'(emb_tbl_prepare(t, fmt, dim, rows, 0, 0, policy, 0, 0));
    table_write(t);
  endtask

  function automatic longint row_bytes(input int fmt, input int dim);
    return fmt == FMT_FP32 ? 4 * dim : 2 * dim;
  endfunction

  // FORMATS AND DIMENSIONS
  task automatic test_bwd_formats(input int opt);
    int dims[4] = '{4, 100, 128, 1024};
    int fmts[3] = '{FMT_FP32, FMT_FP16, FMT_BF16};
    int k;
    emb_bwd_enable(1);
    set_fast();
    for (int f = 0; f < 3; f++)
      for (int d = 0; d < 4; d++) bwd_table(4 * f + d, fmts[f], dims[d], 600, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();

    // duplicates within and across bags, then a second pass over the same rows
    for (int pass = 0; pass < 2; pass++) begin
      for (int t = 0; t < 12; t++) begin
        js_bwd(t, 6, 1, 8, opt);
        emb_js_set("idx_hi", dims[t % 4] == 1024 ? 24 : 40);
        emb_js_set("repeat_pct", 30);
        emb_js_set("empty_pct", 10);
        submit(t % 2);
      end
    end
    wait_done(300000);
  endtask

  // SEGMENTS
  task automatic test_bwd_segments();
    int k, segs;
    int cap128 = emb_bwd_segcap(128), cap4 = emb_bwd_segcap(4);
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 128, 4000, 0);
    bwd_table(1, FMT_FP32, 128, 4000, 0);
    bwd_table(2, FMT_BF16, 4, 20000, 0);
    bwd_table(3, FMT_FP32, 1024, 64, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();

    // A full segment still takes duplicates of its own rows, and only a new distinct row closes it.
    // Rows 0 to 15 fill a dimension-1,024 segment, row 3 joins it, row 16 opens the next one.
    begin
      int order[20] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 3, 16, 3, 17};
      for (int opt = 0; opt < 2; opt++) begin
        js_bwd(3, 5, 4, 4, opt);
        for (int i = 0; i < 20; i++) emb_js_force(i, order[i]);
        submit_k(0, k);
        wait_job(0, k, 100000);
        segs = emb_bwd_segments(0, k);
        if (segs != 2 || emb_bwd_updates(0, k) != 19)
          fail($sformatf("full segment case planned as %0d segments and %0d updates", segs,
                         emb_bwd_updates(0, k)));
      end
    end

    // unique rows within one segment, combined as the whole batch
    js_bwd(0, 16, 6, 10, 0);
    emb_js_set("idx_hi", cap128 - 8);
    submit_k(0, k);
    wait_job(0, k, 100000);
    segs = emb_bwd_segments(0, k);
    if (segs != 1) fail($sformatf("one-segment job planned as %0d segments", segs));

    // duplicates straddling segment boundaries, SGD and Adagrad
    for (int opt = 0; opt < 2; opt++) begin
      js_bwd(opt, 40, 8, 12, opt);
      emb_js_set("idx_hi", 2 * cap128 + cap128 / 2);
      emb_js_set("repeat_pct", 20);
      submit_k(opt, k);
      wait_job(opt, k, 200000);
      segs = emb_bwd_segments(opt, k);
      if (segs < 2) fail($sformatf("segment job planned as %0d segments", segs));
    end

    // short rows, the largest segment
    js_bwd(2, 100, 8, 10, 1);
    emb_js_set("idx_hi", 3 * cap4);
    submit_k(0, k);
    wait_job(0, k, 200000);
    segs = emb_bwd_segments(0, k);
    if (segs < 2) fail($sformatf("dimension 4 job planned as %0d segments", segs));
    wait_done(100000);
  endtask

  // WEIGHTED AND MEAN SCALING
  task automatic test_bwd_scaling();
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP16, 64, 500, 0);
    bwd_table(1, FMT_FP32, 128, 500, 0);
    bwd_table(2, FMT_BF16, 100, 500, 0);
    ring_cfg(0, 5, 1);
    commit();
    for (int i = 0; i < 12; i++) begin
      int pool = i % 3;
      js_bwd(i % 3, 8, 1, 9, (i / 3) % 2);
      emb_js_set("pool", pool);
      emb_js_set("wflag", pool == POOL_WSUM);
      emb_js_set("idx_hi", 60);
      emb_js_set("repeat_pct", 25);
      emb_js_set("empty_pct", 15);
      emb_js_set("idx64", i >= 6);
      emb_js_set("off0", i % 4 == 1 ? 7 : 0);
      submit(0);
    end

    // special gradients and weights: NaN, infinities, signed zeros, subnormals
    for (int i = 0; i < 4; i++) begin
      js_bwd(i % 3, 6, 1, 6, i % 2);
      emb_js_set("pool", i < 2 ? POOL_WSUM : POOL_SUM);
      emb_js_set("wflag", i < 2);
      emb_js_set("wmix", 1);
      emb_js_set("gmix", 1);
      emb_js_set("idx_lo", 100);
      emb_js_set("idx_hi", 140);
      emb_js_set("repeat_pct", 25);
      submit(0);
    end
    wait_done(300000);
  endtask

  // DISPATCH CHECKS
  task automatic test_bwd_dispatch_checks();
    int k;
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 128, 500, 0);
    void'(emb_tbl_prepare(1, FMT_INT8, 64, 500, 0, 0, 0, 0, 0));
    table_write(1);
    void'(emb_tbl_prepare(2, FMT_INT4, 64, 500, 0, 1, 0, 0, 0));
    table_write(2);
    ring_cfg(0, 5, 1);
    commit();

    js_bwd(1, 2, 1, 4, 0);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_UNSUPPORTED, "INT8 table");
    js_bwd(2, 2, 1, 4, 1);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_UNSUPPORTED, "INT4 table");
    js_bwd(0, 2, 1, 4, 0);
    emb_js_set("pool", POOL_MAX);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_UNSUPPORTED, "max pooling");
    js_bwd(5, 2, 1, 4, 0);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_BAD_TABLE, "invalid table");
    js_bwd(0, 2, 1, 4, 0);
    emb_js_set("pool", POOL_WSUM);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_BAD_COMMAND, "weighted sum without weights");
    for (int m = 1; m <= 6; m++) begin
      js_bwd(0, 2, 1, 4, m == 5);
      emb_js_set("misalign", m);
      submit_k(0, k);
      wait_job(0, k, 20000);
      expect_status(0, k, ST_BAD_COMMAND, $sformatf("misplaced field %0d", m));
    end

    // two rules broken at once, the format and pooling check comes first
    js_bwd(1, 2, 1, 4, 0);
    emb_js_set("misalign", 2);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_UNSUPPORTED, "INT8 table with a misaligned index address");
    js_bwd(0, 2, 1, 4, 0);
    emb_js_set("pool", POOL_MAX);
    emb_js_set("misalign", 4);
    submit_k(0, k);
    wait_job(0, k, 20000);
    expect_status(0, k, ST_UNSUPPORTED, "max pooling with a short gradient stride");

    js_bwd(0, 4, 1, 4, 1);
    submit_k(0, k);
    wait_job(0, k, 50000);
    expect_status(0, k, ST_OK, "valid job after the rejected ones");
  endtask

  // ROW AND STATE READ ERRORS
  // Row 7 is read with an error, and under Adagrad the state word of row 9. The rule covers the
  // whole beat, so the state words that share it fail too, in the model as in memory.
  task automatic test_bwd_read_error();
    int k[5];
    int opts[5] = '{0, 1, 1, 1, 0};
    int policy[5] = '{0, 0, 0, 1, 1};
    int state_err[5] = '{0, 0, 1, 1, 0};
    emb_bwd_enable(1);
    set_fast();
    for (int t = 0; t < 5; t++) begin
      longint ra;
      bwd_table(t, FMT_FP32, 64, 300, policy[t]);
    end
    ring_cfg(0, 5, 1);
    commit();
    for (int t = 0; t < 5; t++) begin
      longint a;
      if (state_err[t]) begin
        a = emb_bwd_state_addr(t, 9);
        emb_mem_err_rule(a, a + 4, t % 2 ? 3 : 2, 0);
      end else begin
        a = emb_row_addr(t, 7);
        emb_mem_err_rule(a, a + 256, t % 2 ? 3 : 2, 0);
      end
      js_bwd(t, 6, 3, 6, opts[t]);
      emb_js_set("idx_hi", 40);
      emb_js_force(2, state_err[t] ? 9 : 7);
      emb_js_force(11, state_err[t] ? 9 : 7);
      emb_js_set("repeat_pct", 20);
      submit_k(0, k[t]);
      wait_job(0, k[t], 100000);
      expect_status(0, k[t], policy[t] ? ST_ROW_FAULT : ST_OK, $sformatf("read error case %0d", t));
    end
    emb_mem_err_clear();
  endtask

  // OUT-OF-RANGE INDICES
  task automatic test_bwd_index_policy();
    int k;
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP16, 64, 300, 0);
    bwd_table(1, FMT_FP32, 64, 300, 1);
    bwd_table(2, FMT_FP32, 1024, 300, 1);
    ring_cfg(0, 5, 1);
    commit();

    // zero policy: the index updates nothing and is logged
    for (int opt = 0; opt < 2; opt++) begin
      js_bwd(0, 8, 2, 8, opt);
      emb_js_set("idx_hi", 50);
      emb_js_set("oor_pct", 10);
      emb_js_set("idx64", opt);
      emb_js_force(3, -5);
      submit_k(0, k);
      wait_job(0, k, 100000);
      expect_status(0, k, ST_OK, "out-of-range index, zero policy");
    end

    // mean pooling counts the out-of-range index in n
    js_bwd(0, 8, 2, 8, 1);
    emb_js_set("pool", POOL_MEAN);
    emb_js_set("idx_hi", 50);
    emb_js_set("oor_pct", 15);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_OK, "out-of-range index under mean pooling");

    // fault policy: the job faults inside its only segment, so no row is updated
    js_bwd(1, 16, 4, 4, 1);
    emb_js_set("idx_hi", 50);
    emb_js_force(37, 300);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_INDEX_FAULT, "out-of-range index, fault policy");

    // fault in the third segment: rows of the first two are updated whole or not at all, the third
    // is never written
    js_bwd(2, 12, 4, 4, 0);
    emb_js_set("idx_hi", 300);
    emb_js_force(44, -1);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_INDEX_FAULT, "out-of-range index in a later segment");
    if (emb_bwd_segments(0, k) < 3)
      fail($sformatf("late fault planned with %0d segments", emb_bwd_segments(0, k)));

    // the table takes further jobs
    js_bwd(1, 4, 2, 4, 1);
    emb_js_set("idx_hi", 50);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_OK, "job after the index fault");
  endtask

  // GRADIENT READ ERROR
  task automatic test_bwd_grad_error();
    int k;
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 128, 400, 0);
    ring_cfg(0, 5, 1);
    commit();
    for (int opt = 0; opt < 2; opt++) begin
      js_bwd(0, 12, 2, 6, opt);
      emb_js_set("idx_hi", 100);
      emb_js_set("gerr_bag", 5 + opt);
      submit_k(0, k);
      wait_job(0, k, 100000);
      expect_status(0, k, ST_CTRL_ERROR, "gradient read error");
      emb_mem_err_clear();
    end
    js_bwd(0, 4, 2, 6, 1);
    emb_js_set("idx_hi", 100);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_OK, "job after the gradient errors");
  endtask

  // WRITE ERROR
  task automatic test_bwd_write_error();
    int k;
    longint a;
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 64, 300, 0);
    bwd_table(1, FMT_BF16, 128, 300, 1);
    ring_cfg(0, 5, 1);
    commit();

    // row write fails (SGD on table 0, Adagrad on table 1)
    for (int t = 0; t < 2; t++) begin
      a = emb_row_addr(t, 5);
      emb_mem_err_rule(a, a + row_bytes(t == 0 ? FMT_FP32 : FMT_BF16, t == 0 ? 64 : 128), 2, 1);
      js_bwd(t, 8, 2, 6, t);
      emb_js_set("idx_hi", 40);
      emb_js_force(4, 5);
      submit_k(0, k);
      wait_job(0, k, 100000);
      expect_status(0, k, ST_WRITE_ERROR, "row write error");
      emb_mem_err_clear();
    end

    // state write fails
    a = emb_bwd_state_addr(1, 12);
    emb_mem_err_rule(a, a + 4, 2, 1);
    js_bwd(1, 8, 2, 6, 1);
    emb_js_set("idx_hi", 40);
    emb_js_force(1, 12);
    submit_k(0, k);
    wait_job(0, k, 100000);
    expect_status(0, k, ST_WRITE_ERROR, "state write error");
    emb_mem_err_clear();
  endtask

  // ABORT
  task automatic test_bwd_abort();
    int k, k2, status;
    longint base;
    emb_bwd_enable(1);
    set_fast();
    base = emb_tbl_prepare(0, FMT_FP32, 128, 2000, 0, 0, 0, 0, 0);
    table_write(0);
    emb_mem_lat_rule(base, base + 2000 * 512, 600, 1000);
    ring_cfg(0, 5, 1);
    commit();

    for (int opt = 0; opt < 2; opt++) begin
      js_bwd(0, 64, 12, 16, opt);
      emb_js_set("idx_hi", 900);
      emb_js_set("repeat_pct", 30);
      submit_k(0, k);
      wait_ci(0, k + 1);
      repeat (2500 + 1000 * opt) @(posedge clk);
      if (job_done(0, k)) fail("backward job finished before the abort, make it longer");
      emb_ring_abort_ok(0, 1);
      wr('h018, 1 << 16);
      wr(ring_reg(0, 'h28), 2);
      wait_int(16, 100000);
      wait_job(0, k, 50000);
      expect_status(0, k, ST_ABORTED, "aborted backward job");
      emb_ring_abort_ok(0, 0);
      wr('h018, 1 << 16);
      wr(ring_reg(0, 'h28), 4);

      // the rows take a new job, and a commit of the table applies
      js_bwd(0, 16, 8, 12, opt);
      emb_js_set("idx_hi", 900);
      submit_k(0, k2);
      table_write(0);
      commit();
      wait_job(0, k2, 200000);
      expect_status(0, k2, ST_OK, "backward job after the abort");
    end
    emb_mem_lat_clear();
  endtask

  // FENCES
  // Table 0 rows 0 to 199 are slow, so its first backward job is long. A commit of table 0 then
  // pends, a second backward job on table 0 waits, and a backward job on table 1 and a forward job
  // on the fast rows of table 0 go on.
  task automatic test_bwd_fences();
    int k0, k1, k2, k3, value, epoch0;
    longint base;
    emb_bwd_enable(1);
    set_fast();
    base = emb_tbl_prepare(0, FMT_FP32, 64, 4000, 0, 0, 0, 0, 0);
    table_write(0);
    bwd_table(1, FMT_FP16, 64, 400, 0);
    emb_mem_lat_rule(base, base + 200 * 256, 2500, 3000);
    for (int r = 0; r < 4; r++) ring_cfg(r, 4, 1);
    commit();
    rd('h010, epoch0);

    js_bwd(0, 8, 6, 8, 1);
    emb_js_set("idx_hi", 200);
    submit_k(0, k0);
    wait_ci(0, k0 + 1);
    repeat (200) @(posedge clk);

    // commit of table 0 pends behind the backward job
    table_write(0);
    wr('h00C, 1);
    repeat (50) @(posedge clk);
    rd('h008, value);
    if (!value[1]) fail("commit of a table with a backward job in flight is not pending");

    js_bwd(0, 4, 2, 4, 0);
    emb_js_set("idx_hi", 200);
    submit_k(1, k1);
    js_bwd(1, 6, 2, 6, 1);
    submit_k(2, k2);
    js_basic(0, 6, 2, 6);
    emb_js_set("idx_lo", 1000);
    submit_k(3, k3);

    // the fence holds dispatch only, so the jobs beside it need only dispatch
    wait_ci(2, k2 + 1);
    wait_ci(3, k3 + 1);
    wait_job(3, k3, 20000);
    if (job_done(0, k0)) fail("fence check needs the first backward job still in flight");
    rd('h008, value);
    if (!value[1]) fail("commit applied while the backward job on its table is in flight");
    rd(ring_reg(1, 'h18), value);
    if ((value & 'hFFFF) != k1) fail("backward job dispatched on a table with a commit pending");
    rd('h010, value);
    if (value != epoch0 + 0) fail($sformatf("EPOCH moved to %0d with the commit pending", value));

    wait_job(0, k0, 100000);
    wait_job(1, k1, 100000);
    wait_job(2, k2, 100000);
    if (emb_rec_field(0, k0, "epoch") != epoch0)
      fail("first backward job not stamped with the epoch before the commit");
    if (emb_rec_field(1, k1, "epoch") != epoch0 + 1)
      fail($sformatf("fenced backward job stamped with epoch %0d, expected %0d",
                     emb_rec_field(1, k1, "epoch"), epoch0 + 1));
    emb_mem_lat_clear();
  endtask

  // FORWARD BEHIND BACKWARD WITH A BARRIER
  task automatic fwd_rows(input int r, input int tbl, input int lo, input int count,
                          input bit barrier, input bit any_version, output int k);
    js_basic(tbl, count, 1, 1);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", lo + count);
    emb_js_set("barrier", barrier);
    emb_js_set("fwd_any", any_version);
    for (int i = 0; i < count; i++) emb_js_force(i, lo + i);
    submit_k(r, k);
  endtask

  task automatic test_bwd_fwd_barrier();
    int kf, kb, kw;
    longint early[4];
    emb_bwd_enable(1);
    set_fast();
    void'(emb_tbl_prepare(0, FMT_FP32, 64, 1024, 0, 0, 0, 0, 0));
    table_write(0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();

    // B2: a slow forward miss, an update, then a barrier job that must not merge into the old fill.
    // Bags leave in sequence order, so the barrier job completes after the slow one in any case.
    b2_case(0, 0);
    fwd_rows(0, 0, 0, 32, 1, 0, kf);
    wait_job(0, kf, 50000);

    // R1: rows in the cache, forward misses while the writes land slowly, then a barrier job
    fwd_rows(0, 0, 64, 32, 0, 0, kf);
    wait_job(0, kf, 50000);
    fwd_rows(0, 0, 64, 32, 0, 0, kf);
    wait_job(0, kf, 50000);
    cfg_wr_apply_gap = 8;
    emb_mem_wlat_rule(emb_row_addr(0, 64), emb_row_addr(0, 96), 1500, 2000);
    js_bwd(0, 8, 4, 4, 1);
    emb_js_set("idx_lo", 64);
    emb_js_set("idx_hi", 96);
    submit_k(0, kb);
    wait_ci(0, kb + 1);
    rc_mark_now();
    fork
      for (int i = 0; i < 6; i++) begin
        fwd_rows(1, 0, 64, 32, 0, 1, kw);
        repeat (300) @(posedge clk);
      end
      r1_sample(0, kb, early);
    join
    r1_judge(0, early);
    fwd_rows(0, 0, 64, 32, 1, 0, kf);
    wait_done(200000);
    cfg_wr_apply_gap = 0;
    emb_mem_lat_clear();
    fwd_rows(0, 0, 64, 32, 1, 0, kf);
    wait_done(50000);
  endtask

  // FORWARD BESIDE BACKWARD WITHOUT A BARRIER
  // Write beats land one every few cycles, so a row read that is not fenced against its update
  // returns a mix of old and new beats, which matches no version of the row.
  task automatic test_bwd_fwd_nobarrier();
    int k, kb;
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 128, 512, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    fwd_rows(1, 0, 0, 48, 0, 0, k);
    wait_job(1, k, 50000);
    cfg_wr_apply_gap = 3;
    for (int i = 0; i < 4; i++) begin
      js_bwd(0, 8, 6, 6, i % 2);
      emb_js_set("idx_hi", 48);
      emb_js_set("repeat_pct", 20);
      submit_k(0, kb);
    end
    while (!job_done(0, kb)) begin
      int pending;
      ring_pending(1, pending);
      if (pending < 3) fwd_rows(1, 0, 0, 48, 0, 1, k);
      repeat (100) @(posedge clk);
    end
    wait_done(200000);
    cfg_wr_apply_gap = 0;
  endtask

  // BACKWARD BESIDE FORWARD TRAFFIC
  bit bwd_feed_run;

  task automatic bwd_feed(input int r, input int tbl, input int opt, input int bags);
    while (bwd_feed_run) begin
      int pending;
      ring_pending(r, pending);
      if (pending < 3) begin
        js_bwd(tbl, bags, 32, 32, opt);
        emb_js_set("repeat_pct", 30);
        emb_js_set("lean", 1);
        submit(r);
      end
      repeat (64) @(posedge clk);
    end
  endtask

  task automatic tp_memory(input int stall);
    cfg_lat_min = 150;
    cfg_lat_max = 400;
    cfg_r_stall = stall;
    cfg_ar_bp = 0;
    cfg_aw_bp = 0;
    cfg_w_bp = 0;
    cfg_interleave = 30;
    cfg_tready = 100;
  endtask

  task automatic beside_tables();
    longint fbase, bbase;
    fbase = emb_tbl_prepare(0, FMT_FP16, 128, 4194304, 0, 0, 0, 0, 0);
    table_write(0);
    emb_count_range(fbase, fbase + longint'(4194304) * longint'(emb_tbl_word(0, 4)));
    bbase = emb_tbl_prepare(1, FMT_FP32, 128, 4194304, 0, 0, 0, 0, 0);
    table_write(1);
    emb_wcount_range(bbase, bbase + longint'(4194304) * 512);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
  endtask

  task automatic test_bwd_beside_fwd();
    int window = plusarg_int("tp_window", 20000);
    int warm = plusarg_int("tp_warm", 4000);
    int bags = plusarg_int("tp_bwd_bags", 64);
    int limit = plusarg_int("bwd_limit", -1);
    longint wbeats0;
    real steady, beside, all0, all1;
    emb_bwd_enable(1);
    tp_memory(20);
    if (limit >= 0) wr('h04C, limit);
    beside_tables();
    tp_running = 1'b1;
    fork
      tp_feed(1, 0, 16, 0, 0);
    join_none
    repeat (warm) @(posedge clk);
    tp_measure(window, all0, steady);
    bwd_feed_run = 1'b1;
    fork
      bwd_feed(1, 1, 0, bags);
    join_none
    repeat (warm) @(posedge clk);
    wbeats0 = emb_wcount_beats();
    tp_measure(window, all1, beside);
    $display("forward %0.3f steady, %0.3f beside, all row reads %0.3f and %0.3f, backward row writes %0.4f per cycle",
             steady, beside, all0, all1, real'(emb_wcount_beats() - wbeats0) / real'(window));
    $display("METRIC fwd_beside_bwd_over_steady %0.3f 0.95", beside / steady);
    if (beside / steady < 0.95)
      fail_metric("fwd_beside_bwd_over_steady",
                  $sformatf("forward throughput beside a backward job %0.3f of steady", beside / steady));
    bwd_feed_run = 1'b0;
    tp_running = 1'b0;

    // drain limit, so that a hang fails here and not at the cycle watchdog
    wait_done(longint'(bags) * 8000);
  endtask

  // BACKWARD JOB AT THE LEAST SHARE
  // With BWD_READ_LIMIT at 0 each slice holds one optimizer row at a time while forward rows
  // wait, and a backward job must still finish while forward traffic never stops.
  task automatic test_bwd_least_share();
    int warm = plusarg_int("tp_warm", 4000);
    int bags = plusarg_int("tp_bwd_bags", 4);
    int k;
    longint start, spent, bound;
    emb_bwd_enable(1);
    tp_memory(20);
    wr('h04C, 0);
    beside_tables();
    tp_running = 1'b1;
    fork
      tp_feed(1, 0, 16, 0, 0);
    join_none
    repeat (warm) @(posedge clk);
    js_bwd(1, bags, 32, 32, plusarg_int("tp_opt", 0));
    emb_js_set("repeat_pct", 30);
    emb_js_set("lean", 1);
    submit_k(1, k);
    start = cycle;
    // one row per slice per ROB turnaround, 512 beats at a quarter beat per cycle
    bound = longint'(bags) * 32 * 2048;
    while (!job_done(1, k) && cycle - start <= bound) repeat (16) @(posedge clk);
    spent = cycle - start;
    $display("METRIC bwd_least_share_cycles %0d %0d", spent, bound);
    if (!job_done(1, k))
      fail($sformatf("backward job beside forward traffic not complete after %0d cycles", bound));
    tp_running = 1'b0;
    wait_done(200000);
  endtask

  // BACKWARD THROUGHPUT
  task automatic test_bwd_throughput();
    int opt = plusarg_int("tp_opt", 0);
    int dim = plusarg_int("tp_dim", 128);
    int window = plusarg_int("tp_window", 20000);
    int warm = plusarg_int("tp_warm", 6000);
    longint base, beats0, start;
    real figure;
    real floor = 0.0;
    string name;
    string target = "none";
    if ($value$plusargs("tp_floor=%f", floor) && !(floor > 0.0 && floor < 1.0)) begin
      fail($sformatf("+tp_floor=%0.3f is not a write beat rate between 0 and 1", floor));
      return;
    end
    emb_bwd_enable(1);
    tp_memory(plusarg_int("tp_stall", 20));
    base = emb_tbl_prepare(0, FMT_FP32, dim, 4194304, 0, 0, 0, 0, 0);
    table_write(0);
    emb_wcount_range(base, emb_row_addr(0, 4194304));
    ring_cfg(0, 6, 1);
    commit();
    bwd_feed_run = 1'b1;
    fork
      bwd_feed(0, 0, opt, 64);
    join_none
    repeat (warm) @(posedge clk);
    beats0 = emb_wcount_beats();
    start = cycle;
    repeat (window) @(posedge clk);
    figure = real'(emb_wcount_beats() - beats0) / real'(cycle - start);
    name = $sformatf("bwd_sgd_fp32_d%0d_wbeats", dim);
    if (opt) name = $sformatf("bwd_adagrad_fp32_d%0d_wbeats", dim);
    // 0.6 is held on rows of dimension 128, and a list row may add a floor of its own
    if (dim == 128) target = "0.6";
    if (floor > (dim == 128 ? 0.6 : 0.0)) target = $sformatf("%0.3f", floor);
    $display("METRIC %s %0.3f %s", name, figure, target);
    if (dim == 128 && figure < 0.6) begin
      fail_metric(name, $sformatf("%s %0.3f below 0.6 of one port", name, figure));
    end else if (floor > 0.0 && $rtoi(figure * 1000.0 + 0.5) < $rtoi(floor * 1000.0 + 0.5)) begin
      // Compared at the three places printed, so that a run at the floor passes.
      fail_metric(name, $sformatf("%s %0.3f below its floor of %0.3f", name, figure, floor));
    end
    bwd_feed_run = 1'b0;
    wait_done(1000000);
  endtask

  // READ ERRORS AND HAZARD RELEASE
  // Every update of rows 100 to 179 fails on its row or its state read while the other read of the
  // pair is slow, 80 failed updates against 64 hazard entries, in two jobs so that the error log
  // of 64 records is drained between them. Rows and state words must stay as they were, and a job
  // on the same rows with the errors removed must then complete.
  task automatic bwd_snapshot(input int t, input int row_words, input bit state, output int snap[$]);
    snap.delete();
    for (int r = 100; r < 180; r++) begin
      for (int w = 0; w < row_words; w++) snap.push_back(emb_mem_r32(emb_row_addr(t, r) + 4 * w));
      if (state) snap.push_back(emb_mem_r32(emb_bwd_state_addr(t, r)));
    end
  endtask

  task automatic bwd_unchanged(input int t, input int row_words, input bit state, input int snap[$],
                               input string label);
    int now[$];
    bwd_snapshot(t, row_words, state, now);
    for (int i = 0; i < now.size(); i++) begin
      if (now[i] != snap[i]) begin
        int per_row = row_words + state;
        fail($sformatf("%s: table %0d row %0d %s changed from 0x%08h to 0x%08h after failed reads",
                       label, t, 100 + i / per_row,
                       i % per_row == row_words ? "state word" : $sformatf("word %0d", i % per_row),
                       snap[i], now[i]));
        return;
      end
    end
  endtask

  task automatic test_bwd_read_error_release();
    int fmts[4] = '{FMT_FP32, FMT_FP32, FMT_BF16, FMT_FP16};
    int dims[4] = '{64, 64, 128, 100};
    int opts[4] = '{0, 1, 1, 1};
    int policy[4] = '{0, 0, 0, 1};
    int state_err[4] = '{0, 0, 1, 1};
    int k, k2, snap[$];
    emb_bwd_enable(1);
    set_fast();
    for (int t = 0; t < 4; t++) bwd_table(t, fmts[t], dims[t], 400, policy[t]);
    ring_cfg(0, 5, 1);
    commit();
    for (int t = 0; t < 4; t++) begin
      longint row_lo = emb_row_addr(t, 100), row_hi = emb_row_addr(t, 180);
      longint state_lo = 0, state_hi = 0;
      int row_words = int'(row_bytes(fmts[t], dims[t]) / 4);
      string label = $sformatf("case %0d", t);
      if (opts[t]) begin
        state_lo = emb_bwd_state_addr(t, 100);
        state_hi = emb_bwd_state_addr(t, 180);
      end
      bwd_snapshot(t, row_words, opts[t], snap);

      // errors on one read of each update, the other read slow
      if (state_err[t]) begin
        emb_mem_err_rule(state_lo, state_hi, 2 + t % 2, 0);
        emb_mem_lat_rule(row_lo, row_hi, 700, 900);
      end else begin
        emb_mem_err_rule(row_lo, row_hi, 2 + t % 2, 0);
        if (opts[t]) emb_mem_lat_rule(state_lo, state_hi, 700, 900);
      end
      for (int half = 0; half < 2; half++) begin
        js_bwd(t, 5, 8, 8, opts[t]);
        for (int i = 0; i < 40; i++) emb_js_force(i, 100 + 40 * half + i);
        submit_k(0, k);
        wait_job(0, k, 100000);
        expect_status(0, k, policy[t] ? ST_ROW_FAULT : ST_OK, label);
        drain_errlog();
      end
      bwd_unchanged(t, row_words, opts[t], snap, label);
      emb_mem_err_clear();
      emb_mem_lat_clear();

      // a held hazard entry would stop this job
      js_bwd(t, 16, 8, 8, opts[t]);
      emb_js_set("idx_lo", 100);
      emb_js_set("idx_hi", 180);
      submit_k(0, k2);
      wait_job(0, k2, 40000);
      if (!job_done(0, k2))
        fail($sformatf("%s: job on the rows of the failed updates did not complete, hazard entries held",
                       label));
      expect_status(0, k2, ST_OK, {label, ", job after the read errors"});
    end
  endtask

  // B2 WITH THE TIMING CHECKED
  // A forward job reads 32 rows with a long latency, a backward job updates them and retires, and
  // a barrier job then looks the rows up. The case is reached when the barrier job makes lookups
  // while a read of those rows issued before the update is still outstanding, and none of its
  // lookups may merge into such a fill.
  task automatic b2_case(input int lo, input int opt);
    int kf, kb, kw, met = 0;
    int lat_min = plusarg_int("b2_lat_min", 3000);
    int lat_max = plusarg_int("b2_lat_max", 3500);
    int rows = plusarg_int("b2_rows", 32);
    int bwd_bags = plusarg_int("b2_bwd_bags", 8);
    int gap = plusarg_int("b2_gap", 400);
    longint start, update_from, delta[4], looked, looked_prev, update_at, lo_addr, hi_addr;
    lo_addr = emb_row_addr(0, lo);
    hi_addr = emb_row_addr(0, lo + rows);
    emb_mem_lat_rule(lo_addr, hi_addr, lat_min, lat_max);
    start = cycle;
    fwd_rows(1, 0, lo, rows, 0, 1, kw);
    repeat (gap) @(posedge clk);
    emb_mem_lat_clear();
    rc_mark_now();
    update_from = cycle;
    js_bwd(0, bwd_bags, 4, 4, opt);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", lo + rows);
    submit_k(0, kb);
    fwd_rows(0, 0, lo, rows, 1, 0, kf);
    wait_job(0, kb, 20000);
    update_at = cycle - start;

    // lookups made while a fill older than the update is outstanding
    looked_prev = 0;
    do begin
      int old = emb_reads_before(lo_addr, hi_addr, update_from);
      rc_delta(delta);
      looked = delta[0] + delta[1] + delta[2] + delta[3];
      if (looked > looked_prev && old > 0) met++;
      looked_prev = looked;
      if (old == 0) break;
      repeat (16) @(posedge clk);
    end while (looked < rows && cycle - start < 20000);
    $display("B2 opt %0d: update record %0d cycles after the slow job, %0d sampling intervals with lookups beside an older fill; %0d hits, %0d misses, %0d merges, %0d bypass by %0d cycles",
             opt, update_at, met, delta[0], delta[1], delta[2], delta[3], cycle - start);
    $display("METRIC b2_lookups_beside_older_fill_opt%0d %0d none", opt, met);
    if (met == 0)
      fail_unreached("b2", "no lookup of the barrier job was made while a fill older than the update was outstanding");
    wait_job(0, kf, 50000);
    wait_job(1, kw, 50000);
    rc_delta(delta);
    $display("METRIC b2_barrier_merges_opt%0d %0d 0", opt, delta[2]);
    if (delta[2] != 0)
      fail($sformatf("%0d lookups of the barrier job merged into fills issued before the update", delta[2]));
  endtask

  task automatic test_bwd_b2_slow_fill();
    emb_bwd_enable(1);
    set_fast();
    void'(emb_tbl_prepare(0, FMT_FP32, 64, 1024, 0, 0, 0, 0, 0));
    table_write(0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    for (int opt = 0; opt < 2; opt++) b2_case(200 * opt, opt);
    wait_done(50000);
  endtask

  // R1 WITH THE TIMING CHECKED
  // Rows 64 to 95 are cached, then updated while write beats land one every 16 cycles and write
  // responses take 1,500 to 2,000 cycles. Forward jobs without a barrier are kept queued on the
  // rows meanwhile. Their misses while the update is in flight must not allocate, and a barrier job
  // and two later jobs must read the updated rows.
  bit r1_feed_run;

  task automatic r1_feed(input int lo);
    int k;
    while (r1_feed_run) begin
      int pending;
      ring_pending(1, pending);
      if (pending < 2) fwd_rows(1, 0, lo, 32, 0, 1, k);
      repeat (40) @(posedge clk);
    end
  endtask

  // Cache counters sampled until job k of ring r completes. A record reaches the testbench some
  // cycles after its job retires, so only the counts read 300 cycles or more before the record was
  // seen are taken as inside the update.
  task automatic r1_sample(input int r, input int k, output longint early[4]);
    longint delta[4], first_at, done_at;
    longint seen_at[$], seen_hit[$], seen_miss[$], seen_merge[$], seen_bypass[$];
    first_at = cycle;
    while (!job_done(r, k) && seen_at.size() < 2000) begin
      rc_delta(delta);
      seen_at.push_back(cycle);
      seen_hit.push_back(delta[0]);
      seen_miss.push_back(delta[1]);
      seen_merge.push_back(delta[2]);
      seen_bypass.push_back(delta[3]);
      repeat (50) @(posedge clk);
    end
    done_at = cycle;
    early = '{0, 0, 0, 0};
    foreach (seen_at[i])
      if (seen_at[i] + 300 <= done_at) early = '{seen_hit[i], seen_miss[i], seen_merge[i], seen_bypass[i]};
    $display("R1: update sampled for %0d cycles up to its record; lookups inside it: %0d hits, %0d misses, %0d merges, %0d bypass",
             done_at - first_at, early[0], early[1], early[2], early[3]);
  endtask

  task automatic r1_judge(input int opt, input longint early[4]);
    $display("METRIC r1_missed_lookups_inside_update_opt%0d %0d none", opt, early[1] + early[2] + early[3]);
    if (early[1] != 0)
      fail($sformatf("%0d forward misses allocated while a backward job on their version was in flight",
                     early[1]));
    if (early[1] + early[2] + early[3] == 0)
      fail_unreached("r1", "no forward lookup missed inside the update");
  endtask

  task automatic test_bwd_r1_slow_write();
    int kf, kb;
    longint delta[4], early[4], seen_at[$], seen_hit[$], seen_miss[$], seen_merge[$], seen_bypass[$];
    longint done_at;
    emb_bwd_enable(1);
    set_fast();
    void'(emb_tbl_prepare(0, FMT_FP32, 64, 1024, 0, 0, 0, 0, 0));
    table_write(0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    for (int opt = 0; opt < 2; opt++) begin
      int lo = 64 + 200 * opt;
      for (int i = 0; i < 2; i++) begin
        fwd_rows(0, 0, lo, 32, 0, 0, kf);
        wait_job(0, kf, 50000);
      end
      cfg_wr_apply_gap = 16;
      emb_mem_wlat_rule(emb_row_addr(0, lo), emb_row_addr(0, lo + 32), 1500, 2000);
      js_bwd(0, 16, 4, 4, opt);
      emb_js_set("idx_lo", lo);
      emb_js_set("idx_hi", lo + 32);
      submit_k(0, kb);
      wait_ci(0, kb + 1);
      rc_mark_now();
      r1_feed_run = 1'b1;
      fork
        r1_feed(lo);
      join_none

      // A record reaches the testbench some cycles after its job retires, so only the counts read
      // 300 cycles or more before the record was seen are taken as inside the update.
      seen_at.delete();
      seen_hit.delete();
      seen_miss.delete();
      seen_merge.delete();
      seen_bypass.delete();
      while (!job_done(0, kb) && seen_at.size() < 2000) begin
        rc_delta(delta);
        seen_at.push_back(cycle);
        seen_hit.push_back(delta[0]);
        seen_miss.push_back(delta[1]);
        seen_merge.push_back(delta[2]);
        seen_bypass.push_back(delta[3]);
        repeat (50) @(posedge clk);
      end
      done_at = cycle;
      r1_feed_run = 1'b0;
      early = '{0, 0, 0, 0};
      foreach (seen_at[i])
        if (seen_at[i] + 300 <= done_at) early = '{seen_hit[i], seen_miss[i], seen_merge[i], seen_bypass[i]};
      $display("update dispatched to record in %0d cycles; lookups inside it: %0d hits, %0d misses, %0d merges, %0d bypass",
               done_at - seen_at[0], early[0], early[1], early[2], early[3]);
      $display("METRIC r1_missed_lookups_inside_update_opt%0d %0d none", opt, early[1] + early[2] + early[3]);
      if (early[1] != 0)
        fail($sformatf("%0d forward misses allocated while a backward job on their version was in flight",
                       early[1]));
      if (early[1] + early[2] + early[3] == 0)
        fail_unreached("r1", "no forward lookup missed inside the update");

      fwd_rows(0, 0, lo, 32, 1, 0, kf);
      wait_done(100000);
      cfg_wr_apply_gap = 0;
      emb_mem_lat_clear();

      // lines filled after the update hold the new rows
      for (int i = 0; i < 2; i++) begin
        fwd_rows(0, 0, lo, 32, 0, 0, kf);
        wait_job(0, kf, 50000);
      end
    end
  endtask

  // NO MIX WITH SLOW WRITES
  // As bwd_fwd_nobarrier, with write beats landing one every 12 cycles and forward jobs kept
  // queued on the rows throughout. At least one forward bag must have seen a version between the
  // first and the last update of its row, so the reads did overlap the updates.
  task automatic test_bwd_fwd_nobarrier_slow();
    int k, kb, seen0[4];
    emb_bwd_enable(1);
    set_fast();
    bwd_table(0, FMT_FP32, 128, 512, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    fwd_rows(1, 0, 0, 48, 0, 0, k);
    wait_job(1, k, 50000);
    for (int i = 0; i < 4; i++) seen0[i] = emb_fwd_any_seen(i);
    cfg_wr_apply_gap = 12;
    for (int i = 0; i < 6; i++) begin
      js_bwd(0, 8, 6, 6, i % 2);
      emb_js_set("idx_hi", 48);
      emb_js_set("repeat_pct", 20);
      submit_k(0, kb);
    end
    while (!job_done(0, kb)) begin
      int pending;
      ring_pending(1, pending);
      if (pending < 4) fwd_rows(1, 0, 0, 48, 0, 1, k);
      repeat (50) @(posedge clk);
    end
    wait_done(200000);
    cfg_wr_apply_gap = 0;
    $display("METRIC nobarrier_bags_before_first_update %0d none", emb_fwd_any_seen(1) - seen0[1]);
    $display("METRIC nobarrier_bags_between_updates %0d none", emb_fwd_any_seen(2) - seen0[2]);
    $display("METRIC nobarrier_bags_after_last_update %0d none", emb_fwd_any_seen(3) - seen0[3]);
    if (emb_fwd_any_seen(2) == seen0[2])
      fail("no forward bag saw a row between its first and last update, the reads never overlapped the updates");
  endtask

  // STOPS WHILE A COMMIT PENDS
  // A commit of table 0 pends behind a slow backward job of ring 0, and it also carries a new
  // weight for ring 1. Ring 1 is drained while the commit pends and must stay stopped after it
  // applies. Ring 0 is then aborted, which cuts the backward job and lets the commit apply, and a
  // doorbell written after the abort must wait for RESUME.
  task automatic ring_still(input int r, input int ci_before, input int cycles, input string label);
    int value;
    repeat (cycles) @(posedge clk);
    rd(ring_reg(r, 'h2C), value);
    if (!value[0]) fail($sformatf("%s: ring %0d RSTATUS.stopped clear", label, r));
    rd(ring_reg(r, 'h18), value);
    if ((value & 'hFFFF) != ci_before)
      fail($sformatf("%s: stopped ring %0d dispatched, CI %0d then %0d", label, r, ci_before, value & 'hFFFF));
  endtask

  task automatic wait_records(input int r);
    int ci, cpl;
    longint start = cycle;
    do begin
      rd(ring_reg(r, 'h18), ci);
      rd(ring_reg(r, 'h1C), cpl);
      if (cycle - start > 50000) begin
        fail($sformatf("ring %0d CPL_PI %0d never reached CI %0d", r, cpl & 'hFFFF, ci & 'hFFFF));
        return;
      end
    end while ((cpl & 'hFFFF) != (ci & 'hFFFF));
  endtask

  task automatic test_rings_stop_commit();
    int k0, k1, k2, value, epoch0, ci1, status;
    longint base, start;
    emb_bwd_enable(1);
    set_fast();
    base = emb_tbl_prepare(0, FMT_FP32, 64, 4000, 0, 0, 0, 0, 0);
    table_write(0);
    table_cfg(1, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    emb_mem_lat_rule(base, base + 200 * 256, 2500, 3000);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 4, 1);
    commit();
    rd('h010, epoch0);

    // slow backward job, then a commit of its table and of ring 1's weight
    js_bwd(0, 16, 6, 8, 1);
    emb_js_set("idx_hi", 200);
    submit_k(0, k0);
    wait_ci(0, k0 + 1);
    repeat (200) @(posedge clk);
    wr(ring_reg(1, 'h20), 1 | (2 << 8));
    table_write(0);
    wr('h00C, 1);
    repeat (50) @(posedge clk);
    rd('h008, status);
    if (!status[1]) fail("commit of a table with a backward job in flight is not pending");

    // drain of ring 1 while the commit pends
    wr(ring_reg(1, 'h28), 1);
    rd(ring_reg(1, 'h2C), value);
    if (!value[0]) fail("RSTATUS.stopped clear right after a drain with a commit pending");
    rd(ring_reg(1, 'h18), ci1);
    ci1 &= 'hFFFF;
    js_basic(1, 2, 2, 6);
    submit_k(1, k1);
    ring_still(1, ci1, 1000, "drain with a commit pending");
    rd('h008, status);
    rd('h010, value);
    if (!status[1] || value != epoch0) fail("commit applied with the backward job of its table in flight");
    if (job_done(0, k0)) fail("backward job finished before the abort, make it longer");

    // abort of the backward job lets the commit apply, and a doorbell after the abort waits
    emb_ring_abort_ok(0, 1);
    wr(ring_reg(0, 'h28), 2);
    js_basic(1, 2, 2, 6);
    submit_k(0, k2);
    start = cycle;
    do begin
      rd('h008, status);
      rd('h010, value);
      if (cycle - start > 50000) begin
        fail("pending commit did not apply after the backward job of its table was aborted");
        break;
      end
    end while (status[1] || value == epoch0);
    if (value != epoch0 + 1) fail($sformatf("EPOCH %0d after the pending commit, %0d expected", value, epoch0 + 1));
    $display("METRIC stop_commit_apply_after_abort %0d none", cycle - start);
    wait_job(0, k0, 50000);
    expect_status(0, k0, ST_ABORTED, "aborted backward job");
    if (emb_rec_field(0, k0, "epoch") != epoch0) fail("aborted backward job not stamped with the epoch before the commit");
    ring_still(0, k0 + 1, 1000, "doorbell after an abort");

    // ring 1 keeps its stop across the commit and takes the new weight
    rd(ring_reg(1, 'h24), value);
    if (value[15:0] != 16'h0201) fail($sformatf("ring 1 active CTRL reads 0x%0h after the commit", value));
    ring_still(1, ci1, 500, "drained ring after the commit");
    wr(ring_reg(1, 'h28), 4);
    wait_job(1, k1, 50000);
    expect_status(1, k1, ST_OK, "job of the drained ring after RESUME");
    if (emb_rec_field(1, k1, "epoch") != epoch0 + 1)
      fail($sformatf("job of ring 1 stamped with epoch %0d, %0d expected", emb_rec_field(1, k1, "epoch"), epoch0 + 1));

    // resume of ring 0 once the aborted job's record is written
    wait_int(16, 50000);
    wait_records(0);
    emb_ring_abort_ok(0, 0);
    wr('h018, 3 << 16);
    wr(ring_reg(0, 'h28), 4);
    wait_job(0, k2, 50000);
    expect_status(0, k2, ST_OK, "job rung after the abort");
    wait_done(100000);
    emb_mem_lat_clear();
  endtask
