  // AR HOLDS
  function automatic longint ar_held_total();
    longint sum = 0;
    for (int p = 0; p < NUM_PORTS; p++) sum += ar_held[p];
    return sum;
  endfunction

  function automatic longint ar_holds_total();
    longint sum = 0;
    for (int p = 0; p < NUM_PORTS; p++) sum += ar_holds_met[p];
    return sum;
  endfunction

  task automatic ar_hold_off();
    cfg_ar_hold_len = 0;
    cfg_ar_hold_gap = 0;
  endtask

  // One hold of len/2 to len cycles on every port, then none for a long time
  task automatic ar_hold_once(input int len);
    cfg_ar_hold_gap = 1000000;
    cfg_ar_hold_len = len;
  endtask

  // ROW BURSTS IN TWO SPANS
  // Row bursts accepted in two address spans from a given cycle on. The first row burst of span 1
  // also notes how many bursts of span 0 were then still outstanding.
  longint span_lo[2], span_hi[2], span_from;
  longint span_count[2], span_first[2], span_last[2];
  int     span_outstanding_at_first;
  bit     span_run;

  task automatic span_set(input longint lo0, input longint hi0, input longint lo1, input longint hi1);
    span_lo = '{lo0, lo1};
    span_hi = '{hi0, hi1};
    span_from = cycle;
    span_count = '{0, 0};
    span_first = '{-1, -1};
    span_last = '{-1, -1};
    span_outstanding_at_first = -1;
  endtask

  task automatic span_monitor();
    while (span_run) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint address;
        if (m_axi_arvalid[p] !== 1'b1 || m_axi_arready[p] !== 1'b1) continue;
        if (p == 0 && m_axi_arid[p*AXI_ID_W+:AXI_ID_W] >= 8'hC0) continue;
        address = longint'(m_axi_araddr[p*ADDR_W+:ADDR_W]);
        for (int i = 0; i < 2; i++) begin
          if (address < span_lo[i] || address >= span_hi[i] || cycle < span_from) continue;
          if (span_first[i] < 0) begin
            span_first[i] = cycle;
            if (i == 1) span_outstanding_at_first = emb_reads_before(span_lo[0], span_hi[0], cycle + 1);
          end
          span_last[i] = cycle;
          span_count[i]++;
        end
      end
    end
  endtask

  task automatic span_wait(input int span, input int count, input longint limit);
    longint start = cycle;
    while (span_count[span] < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d row bursts in span %0d after %0d cycles, %0d awaited", span_count[span], span,
                       limit, count));
        return;
      end
    end
  endtask

  task automatic hot_job(input int r, input int t, input int lo, input int rows, inout longint pieces);
    int k;
    js_basic(t, 8, 8, 16);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", lo + rows);
    emb_js_set("repeat_pct", 40);
    emb_js_set("pool", emb_rand(4));
    emb_js_set("wflag", 1);
    submit_only(r, k);
    pieces += job_rows(r, k);
  endtask

  task automatic cold_job(input int r, input int t, input int lo, input int hi, inout longint pieces);
    int k;
    js_basic(t, 6, 24, 32);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", hi);
    emb_js_set("pool", emb_rand(4));
    emb_js_set("wflag", 1);
    submit_only(r, k);
    pieces += job_rows(r, k);
  endtask

  // MISSES UNDER AR HOLDS
  // R returns out of order after 100 to 400 cycles, and every round holds ARREADY low on every port
  // in its own pattern: holds of 300 to 600 cycles, short holds with short gaps, holds of a few
  // cycles with random drops on top, and holds of 1,000 to 2,000 cycles. Hot jobs on a window of 16
  // rows, with repeats close together, run beside cold jobs over 4,096 rows that use up the miss
  // entries and jobs on table 1, whose class allocates no way. Every row piece must count once and
  // every miss or non-allocating read must reach the memory exactly once.
  task automatic test_rc_ar_hold();
    longint hot_base, cold_base, pieces, bursts, delta[4], total[4], held0, holds0, held, holds;
    int hold_len[4] = '{600, 40, 8, 2000};
    int hold_gap[4] = '{300, 20, 2, 200};
    int drop_pct[4] = '{0, 0, 30, 0};
    set_fast();
    cfg_ar_bp = 0;
    cfg_lat_min = 100;
    cfg_lat_max = 400;
    cfg_r_stall = 20;
    cfg_interleave = 50;
    rc_table(0, 8192, 0, hot_base);
    rc_table(1, 4096, 3, cold_base);
    wr('h080 + 4 * 3, 'h00);
    for (int r = 0; r < 3; r++) ring_cfg(r, 5, 1);
    commit();
    span_run = 1'b1;
    fork
      span_monitor();
    join_none
    total = '{0, 0, 0, 0};
    held0 = ar_held_total();
    holds0 = ar_holds_total();

    for (int round = 0; round < 4; round++) begin
      int hot = 200 + 256 * round;
      cfg_ar_bp = drop_pct[round];
      cfg_ar_hold_gap = hold_gap[round];
      cfg_ar_hold_len = hold_len[round];
      pieces = 0;
      rc_mark_now();
      span_set(hot_base, hot_base + 8192 * 128, cold_base, cold_base + 4096 * 128);
      for (int i = 0; i < 3; i++) begin
        hot_job(0, 0, hot, 16, pieces);
        cold_job(1, 0, 4096, 8192, pieces);
        hot_job(1, 0, hot, 16, pieces);
        cold_job(0, 0, 4096, 8192, pieces);
        cold_job(2, 1, 0, 4096, pieces);
      end
      for (int r = 0; r < 3; r++) doorbell(r);
      wait_done(200000);
      bursts = span_count[0] + span_count[1];
      rc_account($sformatf("round %0d", round), pieces, bursts, delta);
      $display("round %0d: %0d pieces, %0d hits, %0d misses, %0d merges, %0d bypass, %0d bursts", round,
               pieces, delta[0], delta[1], delta[2], delta[3], bursts);
      for (int c = 0; c < 4; c++) total[c] += delta[c];
    end
    ar_hold_off();
    cfg_ar_bp = 0;
    span_run = 1'b0;

    held = ar_held_total() - held0;
    holds = ar_holds_total() - holds0;
    $display("METRIC rc_ar_hold_waiting_cycles %0d none", held);
    $display("METRIC rc_ar_hold_holds_met %0d none", holds);
    $display("METRIC rc_ar_hold_merges %0d none", total[2]);
    $display("METRIC rc_ar_hold_bypass %0d none", total[3]);
    if (held < 4000 || holds < 8)
      fail($sformatf("reads waited %0d cycles in %0d AR holds, the case needs 4,000 in 8", held, holds));
    if (total[2] == 0) fail("no piece merged into a fill, the case was not reached");
    if (total[1] == 0 || total[3] == 0) fail("no allocating miss or no non-allocating read, the case was not reached");
  endtask

  // ABORT UNDER AN AR HOLD
  // Ring 0 runs jobs on table 1, whose class allocates no way, so each of their pieces is a
  // non-allocating read that merges with nothing, and hot jobs on table 0. Ring 1 runs hot jobs on
  // the same rows of table 0 and merges into the fills of ring 0. A long hold stops every AR
  // channel, and ring 0 is aborted inside it (round 0), as it ends (round 1) or 20 to 120 cycles
  // after it (round 2). Every job of ring 0 in flight at the abort must end ABORTED, no read of
  // table 1 may start after the abort, and in round 0 some pieces that looked up the cache must
  // never have been read. After RESUME both rings read the same rows again.
  task automatic test_rc_abort_ar_hold();
    longint hot_base, cold_base, pieces, delta[4], held0, start;
    int cpl0, ci0, waiting, value, aborted = 0, dropped, merges = 0;
    set_fast();
    cfg_ar_bp = 0;
    cfg_lat_min = 100;
    cfg_lat_max = 300;
    rc_table(0, 4096, 0, hot_base);
    rc_table(1, 4096, 3, cold_base);
    wr('h080 + 4 * 3, 'h00);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    span_set(hot_base, hot_base + 4096 * 128, cold_base, cold_base + 4096 * 128);
    span_run = 1'b1;
    fork
      span_monitor();
    join_none

    for (int round = 0; round < 3; round++) begin
      int hot = 100 + 1000 * round;
      pieces = 0;
      rc_mark_now();
      span_set(hot_base, hot_base + 4096 * 128, cold_base, cold_base + 4096 * 128);
      for (int i = 0; i < 4; i++) begin
        cold_job(0, 1, 0, 4096, pieces);
        hot_job(0, 0, hot, 32, pieces);
        hot_job(1, 0, hot, 32, pieces);
      end
      doorbell(0);
      doorbell(1);

      // hold of 1,500 to 3,000 cycles once both tables are being read
      span_wait(1, 8, 20000);
      span_wait(0, 8, 20000);
      held0 = ar_held_total();
      ar_hold_once(3000);
      repeat (500 + emb_rand(200)) @(posedge clk);
      if (round > 0) ar_hold_off();
      if (round == 2) repeat (20 + emb_rand(100)) @(posedge clk);
      waiting = 0;
      for (int p = 0; p < NUM_PORTS; p++) if (m_axi_arvalid[p] === 1'b1) waiting++;
      rd(ring_reg(0, 'h1C), cpl0);
      emb_ring_abort_ok(0, 1);
      wr(ring_reg(0, 'h28), 2);
      emb_watch(cold_base, cold_base + 4096 * 128, cycle + 8);
      rd(ring_reg(0, 'h18), ci0);
      cpl0 &= 'hFFFF;
      ci0 &= 'hFFFF;
      $display("round %0d: abort with %0d ports presenting a read, ring 0 records %0d, dispatched %0d, rung %0d",
               round, waiting, cpl0, ci0, emb_ring_pi(0));
      if (round == 0 && waiting == 0) fail("no AR waiting in the hold at the abort");
      if (ci0 == cpl0) fail($sformatf("round %0d: ring 0 had no job in flight at the abort", round));

      // ring 0 stops, ring 1 finishes
      wait_int(16, 100000);
      if (emb_watch_violations() != 0)
        fail($sformatf("ring 0 reported idle with %0d reads of table 1 outstanding", emb_watch_violations()));
      wait_records(0);
      start = cycle;
      do begin
        rd(ring_reg(1, 'h1C), value);
        repeat (16) @(posedge clk);
      end while ((value & 'hFFFF) != emb_ring_pi(1) && cycle - start < 100000);
      emb_watch(0, 0, -1);
      ar_hold_off();
      $display("METRIC rc_abort_ar_hold_waiting_cycles_round%0d %0d none", round, ar_held_total() - held0);

      // jobs in flight at the abort
      for (int j = cpl0; j < ci0; j++) begin
        longint status = emb_rec_field(0, j, "status");
        if (status == ST_ABORTED) aborted++;
        else fail($sformatf("ring 0 cmd %0d was in flight at the abort and completed with status %0d", j, status));
      end

      // pieces looked up and never read
      rc_delta(delta);
      dropped = int'(delta[1] + delta[3] - span_count[0] - span_count[1]);
      merges += int'(delta[2]);
      $display("round %0d: %0d hits, %0d misses, %0d merges, %0d bypass; %0d bursts of table 0, %0d of table 1",
               round, delta[0], delta[1], delta[2], delta[3], span_count[0], span_count[1]);
      $display("METRIC rc_abort_ar_hold_dropped_reads_round%0d %0d none", round, dropped);
      $display("METRIC rc_abort_ar_hold_merges_round%0d %0d none", round, delta[2]);
      if (round == 0 && dropped <= 0) fail("no looked-up read was dropped by the abort inside the hold");

      // resume, the dropped commands run, then both rings read the rows again
      emb_ring_abort_ok(0, 0);
      wr('h018, 1 << 16);
      wr(ring_reg(0, 'h28), 4);
      wait_done(200000);
      for (int i = 0; i < 2; i++) begin
        hot_job(i, 0, hot, 32, pieces);
        cold_job(i, 1, 0, 4096, pieces);
      end
      doorbell(0);
      doorbell(1);
      wait_done(200000);
    end
    span_run = 1'b0;
    $display("METRIC rc_abort_ar_hold_aborted_jobs %0d none", aborted);
    if (merges == 0) fail("no piece merged into a fill");
  endtask

  // FORWARD BESIDE BACKWARD UNDER AR HOLDS
  // As bwd_fwd_nobarrier, with AR holds on every port: FP32 rows under holds of 200 to 400 cycles,
  // then BF16 rows under holds of 8 to 16 cycles with random drops on top. Write beats land one
  // every four or six cycles. Forward one-row bags of ring 1 must each see a whole version of their
  // row. After each batch of three backward jobs a barrier job of ring 0 and a job of ring 1 must
  // see the last version, and the table must end as the serial updates leave it.
  task automatic test_bwd_fwd_ar_hold();
    int k, kb, seen0[4], seen[4];
    int fmts[2] = '{FMT_FP32, FMT_BF16};
    int dims[2] = '{128, 64};
    longint held0, held;
    emb_bwd_enable(1);
    set_fast();
    cfg_ar_bp = 0;
    cfg_lat_min = 20;
    cfg_lat_max = 200;
    for (int t = 0; t < 2; t++) bwd_table(t, fmts[t], dims[t], 512, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();

    for (int t = 0; t < 2; t++) begin
      fwd_rows(1, t, 0, 48, 0, 0, k);
      wait_job(1, k, 50000);
      for (int i = 0; i < 4; i++) seen0[i] = emb_fwd_any_seen(i);
      held0 = ar_held_total();
      cfg_wr_apply_gap = 4 + 2 * t;
      cfg_ar_bp = 30 * t;
      cfg_ar_hold_gap = t == 0 ? 300 : 8;
      cfg_ar_hold_len = t == 0 ? 400 : 16;
      for (int batch = 0; batch < 2; batch++) begin
        for (int i = 0; i < 3; i++) begin
          js_bwd(t, 8, 6, 6, i % 2);
          emb_js_set("idx_hi", 48);
          emb_js_set("repeat_pct", 20);
          submit_k(0, kb);
        end
        while (!job_done(0, kb)) begin
          int pending;
          ring_pending(1, pending);
          if (pending < 4) fwd_rows(1, t, 0, 48, 0, 1, k);
          repeat (50) @(posedge clk);
        end
        wait_done(300000);

        // no update in flight, so both rings read the last version, from lines or memory
        fwd_rows(0, t, 0, 48, 1, 0, k);
        fwd_rows(1, t, 0, 48, 0, 0, k);
        wait_done(100000);
      end
      ar_hold_off();
      cfg_ar_bp = 0;
      cfg_wr_apply_gap = 0;
      held = ar_held_total() - held0;
      for (int i = 0; i < 4; i++) seen[i] = emb_fwd_any_seen(i) - seen0[i];
      $display("METRIC bwd_fwd_ar_hold_t%0d_waiting_cycles %0d none", t, held);
      $display("METRIC bwd_fwd_ar_hold_t%0d_bags_before_first_update %0d none", t, seen[1]);
      $display("METRIC bwd_fwd_ar_hold_t%0d_bags_between_updates %0d none", t, seen[2]);
      $display("METRIC bwd_fwd_ar_hold_t%0d_bags_after_last_update %0d none", t, seen[3]);
      if (held < 1000) fail($sformatf("table %0d: reads waited %0d cycles in AR holds, the case needs 1,000", t, held));
      if (seen[2] == 0)
        fail($sformatf("table %0d: no forward bag saw a row between its first and last update, the reads never overlapped the updates", t));
    end
    if (emb_bwd_compare() != 0) fail("table differs from the serial updates");
  endtask

  // COMMIT WITH OLD MISSES HELD
  // Table 2 gets a new version in a new region while misses of the current version wait in a hold,
  // one of 1,200 to 2,400 cycles for the first two versions and repeated holds of 300 to 600 cycles
  // for the third. The rows of every version are slow, so the old fills are still in flight when
  // jobs of the new version look up the same rows. Those jobs run, and a last pass must hit. Each
  // version reads its own window of 64 rows, so that the old jobs miss.
  task automatic test_commit_ar_hold();
    longint base, old_lo, old_hi, new_lo, new_hi, pieces, delta[4];
    int k;
    set_fast();
    cfg_ar_bp = 0;
    base = emb_tbl_prepare(2, FMT_FP16, 64, 1024, 0, 0, 0, 0, 0);
    emb_mem_lat_rule(base, base + 1024 * 128, 800, 1200);
    table_write(2);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    span_run = 1'b1;
    fork
      span_monitor();
    join_none

    for (int v = 1; v <= 3; v++) begin
      pieces = 0;
      old_lo = base;
      old_hi = base + 1024 * 128;
      span_set(old_lo, old_hi, 0, 0);
      for (int i = 0; i < 4; i++) hot_job(0, 2, 64 * v, 64, pieces);
      doorbell(0);
      span_wait(0, 8, 20000);
      if (v < 3) begin
        ar_hold_once(2400);
        repeat (300) @(posedge clk);
      end else begin
        cfg_ar_hold_gap = 300;
        cfg_ar_hold_len = 600;
        repeat (400) @(posedge clk);
      end

      // new version while the hold lasts
      base = emb_tbl_prepare(2, v % 2 ? FMT_BF16 : FMT_FP16, 64, 1024, 0, 0, 0, 0, 0);
      emb_mem_lat_rule(base, base + 1024 * 128, 800, 1200);
      table_write(2);
      commit();
      new_lo = base;
      new_hi = base + 1024 * 128;
      span_set(old_lo, old_hi, new_lo, new_hi);
      for (int i = 0; i < 3; i++) hot_job(1, 2, 64 * v, 64, pieces);
      doorbell(1);
      wait_done(200000);
      ar_hold_off();
      $display("version %0d: %0d row bursts of the old version after the commit, the last at %0d; first of the new at %0d with %0d old outstanding",
               v, span_count[0], span_last[0], span_first[1], span_outstanding_at_first);
      $display("METRIC commit_ar_hold_old_reads_after_commit_v%0d %0d none", v, span_count[0]);
      $display("METRIC commit_ar_hold_old_outstanding_at_new_v%0d %0d none", v, span_outstanding_at_first);
      if (span_count[0] == 0)
        fail($sformatf("version %0d: no read of the old version was issued after the commit", v));
      if (span_outstanding_at_first <= 0)
        fail($sformatf("version %0d: no old fill was in flight when the new version was first read", v));

      // the new version again, from the cache
      rc_mark_now();
      for (int i = 0; i < 2; i++) hot_job(i, 2, 64 * v, 64, pieces);
      doorbell(0);
      doorbell(1);
      wait_done(100000);
      rc_delta(delta);
      $display("METRIC commit_ar_hold_hits_after_v%0d %0d none", v, delta[0]);
      if (delta[0] == 0) fail($sformatf("version %0d: no hit when its rows were read again", v));
    end
    span_run = 1'b0;
    emb_mem_lat_clear();
  endtask
