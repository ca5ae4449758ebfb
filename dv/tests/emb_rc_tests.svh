  // CACHE COUNTERS
  int rc_mark[NUM_PORTS][4];

  function automatic int rc_reg(input int slice, input int counter);
    return 'h0C0 + 'h10 * slice + 4 * counter;
  endfunction

  task automatic rc_read(output int value[NUM_PORTS][4]);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < 4; c++) rd(rc_reg(p, c), value[p][c]);
  endtask

  task automatic rc_mark_now();
    rc_read(rc_mark);
  endtask

  // Slices that looked up a row piece since the mark
  task automatic rc_slices_used(output int used);
    int now[NUM_PORTS][4];
    rc_read(now);
    used = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      if (now[p][0] + now[p][1] + now[p][2] + now[p][3] !=
          rc_mark[p][0] + rc_mark[p][1] + rc_mark[p][2] + rc_mark[p][3])
        used++;
  endtask

  // Hits, misses, merges and non-allocating reads since the mark, summed over the slices
  task automatic rc_delta(output longint delta[4]);
    int now[NUM_PORTS][4];
    rc_read(now);
    for (int c = 0; c < 4; c++) begin
      delta[c] = 0;
      for (int p = 0; p < NUM_PORTS; p++) delta[c] += longint'(now[p][c] - rc_mark[p][c]) & 64'hFFFF_FFFF;
    end
  endtask

  // Counters are only reported where a test's checks do not need them
  task automatic rc_present(output bit present);
    bit err;
    int value;
    apb.read(rc_reg(0, 0), value, err);
    present = !err;
  endtask

  function automatic longint range_reads();
    longint sum = 0;
    for (int p = 0; p < NUM_PORTS; p++) sum += range_ars[p];
    return sum;
  endfunction

  // Indices of an INT32 job, from its offsets
  function automatic int job_rows(input int r, input int k);
    longint offs = emb_job_field(r, k, "offs");
    int nbags = int'(emb_job_field(r, k, "nbags"));
    return emb_mem_r32(offs + 4 * nbags) - emb_mem_r32(offs);
  endfunction

  // Every row piece that looks up the cache counts once, and every miss that does not merge
  // issues one burst
  task automatic rc_account(input string label, input longint pieces, input longint bursts,
                            output longint delta[4]);
    rc_delta(delta);
    if (delta[0] + delta[1] + delta[2] + delta[3] != pieces)
      fail($sformatf("%s: hits %0d + misses %0d + merges %0d + bypass %0d, %0d row pieces looked up",
                     label, delta[0], delta[1], delta[2], delta[3], pieces));
    if (delta[1] + delta[3] != bursts)
      fail($sformatf("%s: misses %0d + bypass %0d, %0d row bursts seen by the memory", label,
                     delta[1], delta[3], bursts));
  endtask

  task automatic rc_regs_check();
    bit err;
    int value;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < 4; c++) begin
        rd(rc_reg(p, c), value);
        if (value != 0) fail($sformatf("cache counter 0x%03h reads %0d after reset", rc_reg(p, c), value));
        wr_refused(rc_reg(p, c), 1);
      end
    if (NUM_PORTS < 4) begin
      apb.read(rc_reg(NUM_PORTS, 0), value, err);
      if (!err) fail($sformatf("counter of slice %0d, which the build lacks, read without PSLVERR", NUM_PORTS));
    end
    rd('h048, value);
    if (value != (EMB_BUILD_SMALL ? 32 : 256)) fail($sformatf("CACHE_KB reads %0d", value));
  endtask

  // FP16 rows of dimension 64 take one line piece each
  task automatic rc_table(input int t, input int rows, input int cls, output longint base);
    base = emb_tbl_prepare(t, FMT_FP16, 64, rows, 0, 0, 0, cls, 0);
    table_write(t);
  endtask

  task automatic rc_job(input int r, input int t, input int nbags, input int len_min, input int len_max,
                        input int lo, input int hi, inout longint pieces);
    int k;
    js_basic(t, nbags, len_min, len_max);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", hi);
    emb_js_set("pool", emb_rand(3));
    emb_js_set("wflag", 1);
    submit_only(r, k);
    pieces += job_rows(r, k);
  endtask

  // HOT SET
  // Table 0 holds 4,096 rows, and every job reads rows 100 to 147 of it. Each pass runs two jobs on
  // two rings, and the figures per bag come from the counters and the bursts seen by the memory.
  task automatic test_rc_hot();
    longint base, pieces, bursts, delta[4];
    longint first_bursts = 0;
    int passes = 6, bags = 16;
    set_fast();
    rc_regs_check();
    rc_table(0, 4096, 0, base);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    ar_range_lo = base;
    ar_range_hi = base + 4096 * 128;
    for (int pass = 0; pass < passes; pass++) begin
      pieces = 0;
      rc_mark_now();
      bursts = range_reads();
      for (int r = 0; r < 2; r++) rc_job(r, 0, bags / 2, 4, 12, 100, 148, pieces);
      doorbell(0);
      doorbell(1);
      wait_done(100000);
      bursts = range_reads() - bursts;
      rc_account($sformatf("pass %0d", pass), pieces, bursts, delta);
      $display("METRIC rc_hot_pass%0d_hits_per_bag %0.2f none", pass, real'(delta[0]) / bags);
      $display("METRIC rc_hot_pass%0d_row_reads_per_bag %0.2f none", pass, real'(bursts) / bags);
      if (pass == 0) first_bursts = bursts;
      if (pass == passes - 1) begin
        if (delta[0] == 0) fail("no cache hit in the last pass over 48 hot rows");
        if (bursts >= first_bursts)
          fail($sformatf("last pass read %0d bursts, the first %0d", bursts, first_bursts));
      end
    end
  endtask

  // MERGES AND NON-ALLOCATING READS
  // Part one: 32 bags of four rows start with row 7 while its line is slow, so the slices see many
  // misses on one line at once. Part two: 24 bags of 32 distinct rows under long latency keep
  // more than 64 misses in flight per port.
  int rc_peak;
  longint rc_feed_pieces;

  task automatic test_rc_merge();
    longint base, pieces = 0, bursts, delta[4];
    int k;
    set_fast();
    cfg_ar_bp = 0;
    rc_table(0, 8192, 0, base);
    ring_cfg(0, 5, 1);
    commit();
    ar_range_lo = base;
    ar_range_hi = base + 8192 * 128;

    emb_mem_lat_rule(base + 6 * 128, base + 8 * 128, 600, 800);
    rc_mark_now();
    bursts = range_reads();
    js_basic(0, 32, 4, 4);
    emb_js_set("idx_lo", 1000);
    emb_js_set("idx_hi", 2000);
    for (int b = 0; b < 32; b++) emb_js_force(4 * b, 7);
    submit_only(0, k);
    pieces = job_rows(0, k);
    doorbell(0);
    wait_done(100000);
    rc_account("same line", pieces, range_reads() - bursts, delta);
    $display("METRIC rc_merge_same_line_merges %0d none", delta[2]);
    $display("METRIC rc_merge_same_line_reads %0d none", range_reads() - bursts);
    if (delta[2] == 0) fail("32 bags missing row 7 at once gave no merge");
    emb_mem_lat_clear();

    cfg_lat_min = 700;
    cfg_lat_max = 900;
    rc_mark_now();
    bursts = range_reads();
    js_basic(0, 24, 32, 32);
    emb_js_set("idx_lo", 4096);
    emb_js_set("idx_hi", 8192);
    submit_only(0, k);
    pieces = job_rows(0, k);
    doorbell(0);
    rc_peak = 0;
    fork
      while (emb_jobs_pending() != 0) begin
        for (int p = 0; p < NUM_PORTS; p++) if (outstanding[p] > rc_peak) rc_peak = outstanding[p];
        @(posedge clk);
      end
    join_none
    wait_done(100000);
    rc_account("many misses", pieces, range_reads() - bursts, delta);
    $display("METRIC rc_merge_peak_bursts_per_port %0d 64", rc_peak);
    $display("METRIC rc_merge_bypass %0d none", delta[3]);
    // port 0 also carries a few control bursts, so the margin
    if (rc_peak <= 80)
      fail($sformatf("at most %0d bursts in flight on a port, the case needs more than 64 row misses", rc_peak));
    else if (delta[3] == 0)
      fail($sformatf("%0d bursts in flight on a port and no non-allocating read", rc_peak));
  endtask

  // CLASSES
  // Class 1 may use way 0 only, class 2 ways 1 to 7 and class 3 none. Table 1 (class 2) is warmed
  // until a pass over its 16 hot rows hits throughout, table 0 (class 1) then misses on 1,500 lines,
  // and table 1 must still hit throughout. Table 2 (class 3) never allocates.
  task automatic rc_masks(input int m1, input int m2, input int m3);
    wr('h080 + 4 * 1, m1);
    wr('h080 + 4 * 2, m2);
    wr('h080 + 4 * 3, m3);
  endtask

  task automatic rc_masks_check(input int m1, input int m2, input int m3);
    int value, want[4];
    want = '{'hFF, m1, m2, m3};
    for (int c = 0; c < 4; c++) begin
      rd('h0A0 + 4 * c, value);
      if (value != want[c]) fail($sformatf("active CLASS_MASK[%0d] reads 0x%02h, 0x%02h committed", c, value, want[c]));
    end
  endtask

  task automatic test_rc_class();
    longint base0, base1, base2, pieces, bursts, delta[4];
    int settled = 0, used;
    set_fast();
    rc_table(0, 16384, 1, base0);
    rc_table(1, 1024, 2, base1);
    rc_table(2, 1024, 3, base2);
    rc_masks('h01, 'hFE, 'h00);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    rc_masks_check('h01, 'hFE, 'h00);
    ar_range_lo = base1;
    ar_range_hi = base1 + 1024 * 128;

    // warm table 1 until two passes in a row hit throughout
    for (int pass = 0; pass < 10 && settled < 2; pass++) begin
      pieces = 0;
      rc_mark_now();
      bursts = range_reads();
      rc_job(0, 1, 16, 16, 16, 0, 16, pieces);
      doorbell(0);
      wait_done(100000);
      rc_slices_used(used);
      rc_account($sformatf("warm pass %0d", pass), pieces, range_reads() - bursts, delta);
      settled = delta[1] == 0 && delta[2] == 0 && delta[3] == 0 ? settled + 1 : 0;
      $display("warm pass %0d: %0d hits of %0d rows on %0d slices", pass, delta[0], pieces, used);
    end
    if (settled < 2) fail("16 hot rows of table 1 still missed after ten passes");

    // table 0 misses on its own way only
    pieces = 0;
    rc_job(0, 0, 48, 32, 32, 0, 16384, pieces);
    doorbell(0);
    wait_done(100000);
    pieces = 0;
    rc_mark_now();
    bursts = range_reads();
    rc_job(0, 1, 16, 16, 16, 0, 16, pieces);
    doorbell(0);
    wait_done(100000);
    rc_account("table 1 after table 0", pieces, range_reads() - bursts, delta);
    $display("METRIC rc_class_hits_after_other_class %0d %0d", delta[0], pieces);
    if (delta[0] != pieces)
      fail($sformatf("table 1 hit %0d of %0d rows after class 1 traffic, its lines sit in other ways",
                     delta[0], pieces));

    // an empty mask never allocates
    pieces = 0;
    ar_range_lo = base2;
    ar_range_hi = base2 + 1024 * 128;
    rc_mark_now();
    bursts = range_reads();
    for (int i = 0; i < 2; i++) rc_job(0, 2, 8, 8, 8, 0, 24, pieces);
    doorbell(0);
    wait_done(100000);
    rc_account("class 3", pieces, range_reads() - bursts, delta);
    if (delta[3] != pieces)
      fail($sformatf("class 3 with an empty mask: %0d hits, %0d misses, %0d merges, %0d bypass of %0d rows",
                     delta[0], delta[1], delta[2], delta[3], pieces));

    // mask commits under traffic on both rings
    for (int step = 0; step < 6; step++) begin
      int m1 = step % 2 ? 'h0F : 'hF0, m2 = step % 2 ? 'hF0 : 'h0F, m3 = step % 3 ? 'hFF : 'h00;
      pieces = 0;
      rc_job(0, 0, 6, 4, 16, 0, 256, pieces);
      rc_job(1, 1 + step % 2, 6, 4, 16, 0, 64, pieces);
      doorbell(0);
      doorbell(1);
      repeat (200 + emb_rand(400)) @(posedge clk);
      rc_masks(m1, m2, m3);
      commit();
      rc_masks_check(m1, m2, m3);
    end
    wait_done(100000);
  endtask

  // MASK COMMIT UNDER FILLS
  // Job A reads eight rows of table 0 (class 1, every way) in six bags while their fills are held
  // 1,500 cycles, then eight other rows in two bags whose indices are held 2,500 cycles. The commit
  // of an empty class 1 mask falls between the two, so the first rows are installed all the same
  // and the later ones, though stamped before the commit, are read without allocating. Job B then
  // hits on the first rows in every slice and bypasses on the others.
  task automatic rc_force_rows(input int first_rows[8], input int later_rows[8]);
    for (int i = 0; i < 64; i++) emb_js_force(i, i < 48 ? first_rows[i % 8] : later_rows[i % 8]);
  endtask

  task automatic test_rc_class_inflight();
    longint base, idx, bursts, delta[4], start;
    int k, used;
    int first_rows[8], later_rows[8];
    set_fast();
    rc_table(0, 1024, 1, base);
    ring_cfg(0, 4, 1);
    commit();
    ar_range_lo = base;
    ar_range_hi = base + 1024 * 128;
    for (int j = 0; j < 8; j++) begin
      first_rows[j] = 16 * j;
      later_rows[j] = 16 * j + 8;
    end
    emb_mem_lat_rule(base, emb_row_addr(0, 128), 1500, 1800);

    // job A, its last two bags on the second index page
    js_basic(0, 8, 8, 8);
    emb_js_set("off0", 1024 - 48);
    rc_force_rows(first_rows, later_rows);
    submit_only(0, k);
    idx = emb_job_field(0, k, "idx");
    if (idx % 4096 != 0) fail($sformatf("index array at 0x%0h, a page start is needed", idx));
    emb_mem_lat_rule(idx + 4096, idx + 8192, 2500, 2800);
    rc_mark_now();
    bursts = range_reads();
    doorbell(0);
    start = cycle;
    do rc_delta(delta); while (delta[1] + delta[2] < 48 && cycle - start < 2000);
    rc_slices_used(used);
    if (delta[0] != 0 || delta[1] + delta[2] != 48 || delta[3] != 0)
      fail($sformatf("first rows: %0d hits, %0d misses, %0d merges, %0d bypass, 48 misses or merges expected",
                     delta[0], delta[1], delta[2], delta[3]));
    if (used != NUM_PORTS) fail($sformatf("first rows looked up in %0d slices, the case needs all", used));

    wr('h080 + 4 * 1, 0);
    commit();
    rc_masks_check('h00, 'hFF, 'hFF);
    if (emb_reads_before(base, emb_row_addr(0, 128), cycle + 1) == 0)
      fail("no fill of the first rows in flight at the commit, the case was not reached");
    rc_delta(delta);
    if (delta[0] + delta[1] + delta[2] + delta[3] != 48)
      fail("the later rows were looked up before the commit, the case was not reached");
    wait_done(100000);
    rc_account("job A", 64, range_reads() - bursts, delta);
    $display("METRIC rc_class_inflight_later_bypass %0d 16", delta[3]);
    if (delta[3] != 16)
      fail($sformatf("later rows of a job stamped before the commit: %0d hits, %0d misses, %0d merges, %0d bypass, 16 bypass expected",
                     delta[0], delta[1], delta[2], delta[3]));

    // job B after the commit
    emb_mem_lat_clear();
    js_basic(0, 8, 8, 8);
    rc_force_rows(first_rows, later_rows);
    submit_only(0, k);
    rc_mark_now();
    bursts = range_reads();
    doorbell(0);
    wait_done(100000);
    rc_account("job B", 64, range_reads() - bursts, delta);
    $display("METRIC rc_class_inflight_hits %0d 48", delta[0]);
    if (delta[0] != 48 || delta[3] != 16)
      fail($sformatf("job B: %0d hits, %0d misses, %0d merges, %0d bypass, 48 hits and 16 bypass expected",
                     delta[0], delta[1], delta[2], delta[3]));
  endtask

  // VERSIONS
  // Table 0 is refreshed while rings 0 and 1 keep reading its 64 hot rows. Each version is a new
  // region with other contents, so a bag that hit a line of another version, or mixed two, differs
  // from its descriptors. The last step rewrites the rows in place on a quiet engine and commits
  // the same descriptor again, which only the version slot in the tag tells apart.
  task automatic test_rc_swap();
    longint base, pieces = 0, delta[4];
    int versions = 6;
    bit present;
    set_fast();
    rc_table(0, 1024, 0, base);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    for (int i = 0; i < 2; i++) rc_job(i, 0, 8, 4, 12, 0, 64, pieces);
    doorbell(0);
    doorbell(1);
    wait_done(100000);

    tp_running = 1'b1;
    fork
      while (tp_running) begin
        int pending;
        for (int r = 0; r < 2; r++) begin
          ring_pending(r, pending);
          if (pending < 3) begin
            rc_job(r, 0, 4, 2, 10, 0, 64, rc_feed_pieces);
            doorbell(r);
          end
        end
        repeat (50) @(posedge clk);
      end
    join_none
    for (int v = 1; v <= versions; v++) begin
      repeat (1500 + emb_rand(1000)) @(posedge clk);
      rc_table(0, 1024, 0, base);
      commit();
    end
    repeat (2000) @(posedge clk);
    tp_running = 1'b0;
    wait_done(200000);
    begin
      bit seen[int];
      for (int r = 0; r < 2; r++)
        for (int k = 0; k < emb_ring_pi(r); k++) seen[int'(emb_rec_field(r, k, "epoch"))] = 1'b1;
      $display("METRIC rc_swap_epochs_with_jobs %0d %0d", seen.num(), versions + 1);
      if (seen.num() < versions + 1)
        fail($sformatf("jobs ran in %0d epochs, the swaps make %0d", seen.num(), versions + 1));
    end

    // same base, new rows
    for (int i = 0; i < 2; i++) rc_job(i, 0, 8, 8, 8, 0, 64, pieces);
    doorbell(0);
    doorbell(1);
    wait_done(100000);
    for (int row = 0; row < 64; row++)
      for (int e = 0; e < 64; e++)
        emb_mem_w16(emb_row_addr(0, row) + 2 * e, emb_mem_r32(emb_row_addr(0, row) + 2 * e) ^ 'h0100);
    table_write(0);
    commit();
    rc_present(present);
    if (present) rc_mark_now();
    for (int i = 0; i < 2; i++) rc_job(i, 0, 8, 8, 8, 0, 64, pieces);
    doorbell(0);
    doorbell(1);
    wait_done(100000);
    if (present) begin
      rc_delta(delta);
      $display("METRIC rc_swap_in_place_hits %0d none", delta[0]);
    end
  endtask

  // ERRORED FILL
  // The third beat of row 77 (FP32, dimension 64, one whole line) fails once, under the zero
  // policy, while its line is slow. Twelve bags of four rows start with row 77 and a 240-row bag
  // holds it at positions 0 and 200, so requests merge into the failing fill and the read at
  // position 200 is issued after the fill has returned. A later job reads row 77 again. Which
  // reads failed is taken from the error log, and every other read must give the row exactly.
  task automatic test_rc_read_error();
    longint row, delta[4];
    int k, beat_bytes = DATA_W / 8;
    bit present;
    set_fast();
    cfg_r_stall = 0;
    table_cfg(0, FMT_FP32, 64, 1024, 0, 0, 0, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
    row = emb_row_addr(0, 77);
    emb_mem_lat_rule(row, row + 256, 400, 500);
    emb_mem_err_once(row + 2 * beat_bytes, row + 2 * beat_bytes + 1, 2, 1);
    rc_present(present);
    if (present) rc_mark_now();
    js_basic(0, 12, 4, 4);
    for (int b = 0; b < 12; b++) emb_js_force(4 * b, 77);
    submit_only(0, k);
    js_basic(0, 1, 240, 240);
    emb_js_force(0, 77);
    emb_js_force(200, 77);
    submit_only(1, k);
    doorbell(0);
    doorbell(1);
    wait_done(100000);
    if (present) begin
      rc_delta(delta);
      $display("METRIC rc_read_error_merges %0d none", delta[2]);
      if (delta[2] == 0) fail("no request merged into a fill of row 77, the case was not reached");
    end
    if (emb_mem_err_once_left() != 0) fail("row 77 was never read with its error armed");

    js_basic(0, 3, 6, 6);
    emb_js_set("pool", 2);
    for (int p = 0; p < 18; p += 4) emb_js_force(p, 77);
    submit(0);
    wait_done(100000);
    emb_mem_lat_clear();
  endtask

  // ABORT AND SLOT REUSE
  task automatic test_rc_abort_reuse();
    set_fast();
    commit_abort_part(1, 24);
  endtask

  // CANCEL BESIDE A MERGE
  // Per slice, the cycles in which the cancel of a tag rises while a merge into an MSHR of that
  // tag lands (decided in the cycle before, so its flag is set) or would land (turned away by the
  // cancel). Either counts as waiting when the MSHR's read is still in emb_rd, where the drop
  // check reads the merge flag in that cycle.
  wire [NUM_PORTS*NUM_TAGS-1:0] cm_looked;
  wire [31:0] cm_landed[NUM_PORTS];
  wire [31:0] cm_blocked[NUM_PORTS];
  wire [31:0] cm_landed_waiting[NUM_PORTS];
  wire [31:0] cm_blocked_waiting[NUM_PORTS];
  wire [31:0] cm_merges[NUM_PORTS];
  bit cm_clear;

  genvar cm_port;
  generate
    for (cm_port = 0; cm_port < NUM_PORTS; cm_port++) begin : g_cancel_merge
      wire [NUM_TAGS-1:0] cancel = dut.g_slice[cm_port].u_slice.u_rc.cq_cancel;
      wire would_merge = dut.g_slice[cm_port].u_slice.u_rc.c_look_q &&
          !dut.g_slice[cm_port].u_slice.u_rc.c_nocache_q && !dut.g_slice[cm_port].u_slice.u_rc.c_hit &&
          dut.g_slice[cm_port].u_slice.u_rc.live_match && dut.g_slice[cm_port].u_slice.u_rc.cand_covers &&
          dut.g_slice[cm_port].u_slice.u_rc.merge_free && !dut.g_slice[cm_port].u_slice.u_rc.bwd_blocked &&
          !dut.g_slice[cm_port].u_slice.u_rc.cand_dropped;
      wire merge = dut.g_slice[cm_port].u_slice.u_rc.o_merge;
      wire [RC_MSHR_W-1:0] cand = dut.g_slice[cm_port].u_slice.u_rc.cand_idx;
      wire [MSHRS*TAG_W-1:0] mshr_tags = dut.g_slice[cm_port].u_slice.u_rc.u_mshr.ms_tag;
      wire push = dut.g_slice[cm_port].u_slice.u_rc.iss_valid && dut.g_slice[cm_port].u_slice.u_rc.iss_mshr_valid;
      wire [RC_MSHR_W-1:0] push_mshr = dut.g_slice[cm_port].u_slice.u_rc.iss_mshr;
      wire pop = dut.g_slice[cm_port].u_slice.u_rd.head_pop && dut.g_slice[cm_port].u_slice.u_rd.head_mshr_valid;
      wire [RC_MSHR_W-1:0] pop_mshr = dut.g_slice[cm_port].u_slice.u_rd.head_mshr;
      wire lookup = dut.g_slice[cm_port].u_slice.u_rc.lkp_valid;
      wire [TAG_W-1:0] lookup_tag = dut.g_slice[cm_port].u_slice.u_rc.lkp_tag;

      logic [NUM_TAGS-1:0] cancel_q;
      logic [MSHRS-1:0] waiting_q;  // MSHR reads pushed to emb_rd and not yet popped
      logic merge_q;
      logic [RC_MSHR_W-1:0] merge_mshr_q;
      logic [NUM_TAGS-1:0] looked;
      int landed, blocked, landed_waiting, blocked_waiting, merges;

      always @(posedge clk) begin
        logic [NUM_TAGS-1:0] rising;
        logic [MSHRS-1:0] waiting;
        logic [TAG_W-1:0] cand_tag, merged_tag;
        rising = cancel & ~cancel_q;
        waiting = waiting_q;
        if (push) waiting[push_mshr] = 1'b1;
        cand_tag = mshr_tags[cand*TAG_W+:TAG_W];
        merged_tag = mshr_tags[merge_mshr_q*TAG_W+:TAG_W];
        if (!rst_n) begin
          cancel_q <= '0;
          waiting_q <= '0;
          merge_q <= 1'b0;
        end else begin
          if (would_merge && rising[cand_tag]) begin
            blocked <= blocked + 1;
            if (waiting[cand]) blocked_waiting <= blocked_waiting + 1;
          end
          if (merge_q && rising[merged_tag]) begin
            landed <= landed + 1;
            if (waiting[merge_mshr_q]) landed_waiting <= landed_waiting + 1;
          end
          if (pop) waiting[pop_mshr] = 1'b0;
          waiting_q <= waiting;
          cancel_q <= cancel;
          merge_q <= merge;
          merge_mshr_q <= cand;
        end
        if (merge) merges <= merges + 1;
        if (cm_clear) looked <= '0;
        else if (lookup) looked[lookup_tag] <= 1'b1;
      end

      assign cm_looked[cm_port*NUM_TAGS+:NUM_TAGS] = looked;
      assign cm_landed[cm_port] = landed;
      assign cm_blocked[cm_port] = blocked;
      assign cm_landed_waiting[cm_port] = landed_waiting;
      assign cm_blocked_waiting[cm_port] = blocked_waiting;
      assign cm_merges[cm_port] = merges;
    end
  endgenerate

  function automatic int cm_sum(input int which);
    int sum = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      case (which)
        0: sum += int'(cm_landed[p]);
        1: sum += int'(cm_blocked[p]);
        2: sum += int'(cm_landed_waiting[p]);
        3: sum += int'(cm_blocked_waiting[p]);
        default: sum += int'(cm_merges[p]);
      endcase
    return sum;
  endfunction

  function automatic int cm_tags_looked();
    logic [NUM_TAGS-1:0] tags = '0;
    for (int p = 0; p < NUM_PORTS; p++) tags |= cm_looked[p*NUM_TAGS+:NUM_TAGS];
    return $countones(tags);
  endfunction

  // Eight bags of twelve rows, each one of eight even rows, one per line, that every job of
  // the round shares
  task automatic cm_job(input int r, input int hot);
    int k;
    js_basic(0, 8, 12, 12);
    emb_js_set("pool", emb_rand(4));
    emb_js_set("wflag", 1);
    for (int pos = 0; pos < 96; pos++) emb_js_force(pos, hot + 2 * emb_rand(8));
    submit_only(r, k);
  endtask

  // ABORT AS A MERGE LANDS
  // Rings 0 and 1 each run two jobs on table 0. From the first lookup every AR channel is held,
  // so the shared rows' first misses wait in emb_rd while later pieces merge into them. Ring 0
  // is aborted while the merges go on, and the round counts the slices in which the cancel rose
  // in the cycle a merge into one of its MSHRs landed or was turned away. Rounds repeat on new
  // rows until that case is reached with the MSHR's read still waiting.
  task automatic test_rc_cancel_merge();
    longint base;
    int cpl0, ci0, value, merges0, reached = 0, aborted = 0;
    longint start;
    set_fast();
    cfg_ar_bp = 0;
    rc_table(0, 4096, 0, base);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();

    for (int round = 0; round < 6 && reached == 0; round++) begin
      int hot = 256 * round;
      cm_clear = 1'b1;
      repeat (2) @(posedge clk);
      cm_clear = 1'b0;
      for (int i = 0; i < 2; i++) begin
        cm_job(0, hot);
        cm_job(1, hot);
      end
      doorbell(0);
      doorbell(1);

      // The hold starts at the first lookup, so that the first misses of the shared lines wait
      // in emb_rd.
      start = cycle;
      while (cm_tags_looked() == 0 && cycle - start < 20000) @(posedge clk);
      if (cm_tags_looked() == 0) fail($sformatf("round %0d: no row was looked up", round));
      ar_hold_once(2400);
      merges0 = cm_sum(4);
      start = cycle;
      while (cm_sum(4) < merges0 + 4 && cycle - start < 2000) @(posedge clk);

      // no job of ring 0 can complete while its reads are held
      emb_ring_abort_ok(0, 1);
      wr(ring_reg(0, 'h28), 2);
      rd(ring_reg(0, 'h1C), cpl0);
      rd(ring_reg(0, 'h18), ci0);
      cpl0 &= 'hFFFF;
      ci0 &= 'hFFFF;
      if (ci0 == cpl0) fail($sformatf("round %0d: ring 0 had no job in flight at the abort", round));

      // ring 0 stops, ring 1 finishes
      wait_int(16, 100000);
      wait_records(0);
      start = cycle;
      do begin
        rd(ring_reg(1, 'h1C), value);
        repeat (16) @(posedge clk);
      end while ((value & 'hFFFF) != emb_ring_pi(1) && cycle - start < 100000);
      ar_hold_off();
      for (int j = cpl0; j < ci0; j++) begin
        longint status = emb_rec_field(0, j, "status");
        if (status == ST_ABORTED) aborted++;
        else fail($sformatf("ring 0 cmd %0d was in flight at the abort and completed with status %0d", j, status));
      end
      reached = cm_sum(2) + cm_sum(3);
      $display("round %0d: %0d merges after the hold began, cancel beside a landed merge %0d (%0d waiting), beside a turned-away merge %0d (%0d waiting)",
               round, cm_sum(4) - merges0, cm_sum(0), cm_sum(2), cm_sum(1), cm_sum(3));

      // resume, the dropped commands run
      emb_ring_abort_ok(0, 0);
      wr('h018, 1 << 16);
      wr(ring_reg(0, 'h28), 4);
      wait_done(200000);
    end
    $display("METRIC rc_cancel_merge_landed %0d none", cm_sum(0));
    $display("METRIC rc_cancel_merge_landed_waiting %0d none", cm_sum(2));
    $display("METRIC rc_cancel_merge_turned_away %0d none", cm_sum(1));
    $display("METRIC rc_cancel_merge_turned_away_waiting %0d none", cm_sum(3));
    $display("METRIC rc_cancel_merge_aborted_jobs %0d none", aborted);
    if (reached == 0)
      fail("no cancel rose in the cycle a merge into its MSHR landed while the MSHR's read waited in emb_rd");
  endtask
