  // WRITE STEPS
  int rc_write_pieces_per_row;

  // Forward job with bags of len rows each, bag b reading rows[len*b] onwards. The bags go to
  // memory at out with the given stride, or to the stream when out is 0.
  task automatic rc_write_spec(input int tbl, input int len, input int rows[$], input bit barrier,
                               input longint out, input int stride);
    js_basic(tbl, rows.size() / len, len, len);
    emb_js_set("barrier", barrier);
    if (out != 0) begin
      emb_js_set("mem", 1);
      emb_js_set("out", out);
      emb_js_set("ostride", stride);
    end
    foreach (rows[i]) emb_js_force(i, rows[i]);
  endtask

  task automatic rc_write_job(input int r, input int tbl, input int len, input int rows[$],
                              input bit barrier, input longint out, input int stride, output int k);
    rc_write_spec(tbl, len, rows, barrier, out, stride);
    submit_only(r, k);
  endtask

  // Reads the rows until every slice holds all of them. The first pass, one row to a bag, must find
  // none of them in the cache. Later passes read the whole row list in each of two bags per slice,
  // in two jobs of one bag per slice. A bag goes to a slice by load, so a later
  // bag of one row may go to any slice, and only a pass in which every slice hit throughout shows
  // that each slice holds every row. Rows that share a line with one whose fill is in flight may be
  // read without allocating on a pass, and later passes install them.
  task automatic rc_write_warm(input int r, input int tbl, input int rows[$], input string label);
    longint delta[4], pieces = 0;
    int k, pass, now[NUM_PORTS][4], every[$];
    bit settled = 0;
    for (int b = 0; b < NUM_PORTS; b++) every = {every, rows};
    for (pass = 0; pass < 12 && !settled; pass++) begin
      rc_mark_now();
      if (pass == 0) rc_write_job(r, tbl, 1, rows, 0, 0, 0, k);
      else
        for (int j = 0; j < 2; j++) rc_write_job(r, tbl, rows.size(), every, 0, 0, 0, k);
      doorbell(r);
      wait_done(50000);
      if (pass == 0) begin
        rc_delta(delta);
        pieces = delta[0] + delta[1] + delta[2] + delta[3];
        $display("%s: first read of %0d rows, %0d hits, %0d misses, %0d merges, %0d bypass", label,
                 rows.size(), delta[0], delta[1], delta[2], delta[3]);
        if (delta[0] != 0 || delta[1] == 0 || pieces % rows.size() != 0) begin
          fail($sformatf("%s: the first read hit or allocated nothing, the case was not reached", label));
          return;
        end
        rc_write_pieces_per_row = int'(pieces / rows.size());
      end else begin
        rc_read(now);
        settled = 1;
        for (int p = 0; p < NUM_PORTS; p++)
          if (now[p][0] == rc_mark[p][0] || now[p][1] != rc_mark[p][1] || now[p][2] != rc_mark[p][2] ||
              now[p][3] != rc_mark[p][3])
            settled = 0;
      end
    end
    if (!settled)
      fail($sformatf("%s: some slice still missed or read none of the rows after %0d passes, the case was not reached",
                     label, pass));
    else
      $display("%s: every slice hit every row on pass %0d", label, pass - 1);
  endtask

  // Rows left alone by the write must hit in the read behind it, which shows that the lines of
  // that read were still in the cache
  task automatic rc_write_reached(input string label, input int kept_rows, input longint delta[4]);
    longint kept = longint'(kept_rows) * rc_write_pieces_per_row;
    $display("%s: %0d hits, %0d misses, %0d merges, %0d bypass, %0d pieces of unwritten rows", label,
             delta[0], delta[1], delta[2], delta[3], kept);
    if (delta[0] < kept)
      fail($sformatf("%s: %0d hits, fewer than the %0d pieces of the rows that were not written, the case was not reached",
                     label, delta[0], kept));
    else
      $display("%s: the case was reached", label);
  endtask

  // MEMORY OUTPUT OVER CACHED ROWS
  // Command 0 reads the four rows of table 1 into the cache, command 1 writes four bags of table 0
  // over them, and command 2 reads them again behind a barrier. A twin sequence on ring 1 writes
  // elsewhere, and its command 2 must hit on every piece that its command 0 allocated, so the
  // first sequence would hit there without its write.
  task automatic test_rc_write_mem_out();
    longint base1, twin_out, delta[4], installed, twin_installed;
    int k, rows[$], sources[$];
    rows = '{0, 1, 2, 3};
    sources = '{10, 11, 12, 13};
    cfg_lat_min = 10;
    cfg_lat_max = 10;
    cfg_interleave = 0;
    void'(emb_tbl_prepare(0, FMT_FP32, 16, 100, 64, 0, 0, 0, 0));
    table_write(0);
    base1 = emb_tbl_prepare(1, FMT_FP32, 16, 4, 64, 0, 0, 0, 0);
    table_write(1);
    void'(emb_tbl_prepare(2, FMT_FP32, 16, 100, 64, 0, 0, 0, 0));
    table_write(2);
    void'(emb_tbl_prepare(3, FMT_FP32, 16, 4, 64, 0, 0, 0, 0));
    table_write(3);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 4, 1);
    commit();
    $display("table 1 row 0 element 0 0x%08h, table 0 row 10 element 0 0x%08h", emb_mem_r32(base1),
             emb_mem_r32(emb_row_addr(0, 10)));

    // command 0
    rc_mark_now();
    rc_write_job(0, 1, 1, rows, 0, 0, 0, k);
    doorbell(0);
    wait_done(50000);
    rc_delta(delta);
    installed = delta[1];
    $display("command 0: %0d hits, %0d misses, %0d merges, %0d bypass", delta[0], delta[1], delta[2], delta[3]);
    if (delta[0] != 0 || delta[1] == 0)
      fail("command 0 hit or allocated nothing, the case was not reached");

    // commands 1 and 2
    // Command 1 reads rows of table 0 for the first time, so every hit of the pair is command 2's.
    rc_mark_now();
    rc_write_job(0, 0, 1, sources, 0, base1, 64, k);
    rc_write_job(0, 1, 1, rows, 1, 0, 0, k);
    doorbell(0);
    wait_done(50000);
    rc_delta(delta);
    $display("command 2: %0d hits, %0d pieces installed by command 0", delta[0], installed);

    // twin sequence
    rc_mark_now();
    rc_write_job(1, 3, 1, rows, 0, 0, 0, k);
    doorbell(1);
    wait_done(50000);
    rc_delta(delta);
    twin_installed = delta[0] == 0 ? delta[1] : 0;
    twin_out = emb_alloc(4 * 64, 4096);
    emb_region_noise(twin_out, 4 * 64);
    rc_mark_now();
    rc_write_job(1, 2, 1, sources, 0, twin_out, 64, k);
    rc_write_job(1, 3, 1, rows, 1, 0, 0, k);
    doorbell(1);
    wait_done(50000);
    rc_delta(delta);
    $display("command 2 of the twin sequence: %0d hits, %0d pieces installed by its command 0", delta[0],
             twin_installed);
    if (delta[0] != twin_installed || twin_installed != installed)
      fail($sformatf("command 2 of the twin sequence hit %0d pieces, its command 0 installed %0d and command 0 %0d, the case was not reached",
                     delta[0], twin_installed, installed));
    else
      $display("memory output over cached rows: the case was reached");
  endtask

  // WIDE BAG OVER CACHED ROWS
  // Two bags of dimension 1,024 (4,096 bytes each) go to memory over rows 0 to 127 of table 2,
  // whose rows are 64 bytes. Rows from 128 on are not written. Table 3 is in a class without
  // ways, so its rows take no line from table 2. The unwritten rows lead the read behind the
  // barrier, so in every slice they are looked up before any miss of that read allocates a way.
  task automatic test_rc_write_wide_bag();
    longint base2, delta[4];
    int k, rows[$], sources[$];
    rows = '{128, 129, 140, 159, 0, 1, 31, 32, 62, 63, 64, 65, 100, 126, 127};
    sources = '{1, 2, 5, 6};
    set_fast();
    base2 = emb_tbl_prepare(2, FMT_FP32, 16, 160, 64, 0, 0, 0, 0);
    table_write(2);
    void'(emb_tbl_prepare(3, FMT_FP32, 1024, 16, 0, 0, 0, 1, 0));
    table_write(3);
    wr('h080 + 4 * 1, 0);
    ring_cfg(0, 4, 1);
    commit();
    rc_write_warm(0, 2, rows, "wide bag, table 2");

    rc_mark_now();
    rc_write_job(0, 3, 2, sources, 0, base2, 4096, k);
    rc_write_job(0, 2, 1, rows, 1, 0, 0, k);
    doorbell(0);
    wait_done(100000);
    rc_delta(delta);
    rc_write_reached("wide bag, read behind the barrier", 4, delta);
  endtask

  // BACKWARD UPDATE UNDER ANOTHER DESCRIPTOR
  // Tables 0 and 1 describe the same bytes. Table 1 is read into the cache, a backward SGD job on
  // table 0 updates rows 0 to 7, and a barrier job reads table 1 again. Rows 16 to 20 are not
  // updated.
  task automatic test_rc_write_alias_bwd();
    longint base0, delta[4];
    int k, rows[$];
    rows = '{0, 1, 2, 3, 4, 5, 6, 7, 16, 17, 18, 19, 20};
    set_fast();
    base0 = emb_tbl_prepare(0, FMT_FP32, 32, 64, 0, 0, 0, 0, 0);
    table_write(0);
    void'(emb_tbl_prepare_at(1, base0, FMT_FP32, 32, 64, 128, 0));
    table_write(1);
    ring_cfg(0, 4, 1);
    commit();
    rc_write_warm(0, 1, rows, "alias, table 1");

    rc_mark_now();
    js_bwd(0, 4, 3, 3, 0);
    emb_js_set("idx_lo", 0);
    emb_js_set("idx_hi", 8);
    for (int i = 0; i < 8; i++) emb_js_force(i, i);
    submit_only(0, k);
    rc_write_job(0, 1, 1, rows, 1, 0, 0, k);
    doorbell(0);
    wait_done(100000);
    rc_delta(delta);
    rc_write_reached("alias, read behind the barrier", 5, delta);
  endtask

  // ADAGRAD STATE UNDER ANOTHER DESCRIPTOR
  // Table 1 describes the Adagrad state words of table 0, sixteen to a row. Table 1 is read into
  // the cache, a backward Adagrad job on table 0 updates rows 0 to 7 and 100 to 103, whose state
  // words lie in rows 0 and 6 of table 1, and a barrier job writes table 1 to memory. Rows 8 to 15
  // of table 1 share no line with an updated state word. The C model checks the barrier bags.
  task automatic test_rc_write_state_alias();
    longint state, out, delta[4];
    int k, rows[$], changed = 0, old_words = 0;
    bit [31:0] old[16][16];
    rows = '{0, 1, 6, 7, 8, 9, 12, 13, 15};
    set_fast();
    void'(emb_tbl_prepare(0, FMT_FP32, 16, 256, 64, 0, 0, 0, 0));
    table_write(0);
    ring_cfg(0, 4, 1);
    commit();
    state = emb_bwd_state_addr(0, 0);
    void'(emb_tbl_prepare_at(1, state, FMT_FP32, 16, 16, 64, 0));
    table_write(1);
    commit();
    $display("state: table 0 state base 0x%0h, table 1 at 0x%0h", state, emb_row_addr(1, 0));
    rc_write_warm(0, 1, rows, "state, table 1");
    foreach (rows[i])
      for (int e = 0; e < 16; e++) old[i][e] = emb_mem_r32(emb_row_addr(1, rows[i]) + 4 * e);

    // update, then the barrier read
    out = emb_alloc(64 * rows.size(), 4096);
    emb_region_noise(out, 64 * rows.size());
    rc_mark_now();
    js_bwd(0, 4, 3, 3, 1);
    emb_js_set("idx_lo", 0);
    emb_js_set("idx_hi", 8);
    for (int i = 0; i < 12; i++) emb_js_force(i, i < 8 ? i : 92 + i);
    submit_only(0, k);
    rc_write_job(0, 1, 1, rows, 1, out, 64, k);
    doorbell(0);
    wait_done(100000);
    rc_delta(delta);

    // state words that changed, and those the barrier job still read old
    foreach (rows[i])
      for (int e = 0; e < 16; e++) begin
        bit [31:0] now = emb_mem_r32(emb_row_addr(1, rows[i]) + 4 * e);
        if (now != old[i][e]) begin
          changed++;
          if (emb_mem_r32(out + 64 * i + 4 * e) == old[i][e]) old_words++;
        end
      end
    $display("state: %0d state words changed by the update, %0d of them read old by the barrier job",
             changed, old_words);
    if (changed == 0) fail("state: the update changed no state word, the case was not reached");
    rc_write_reached("state, read behind the barrier", 5, delta);
  endtask

  // COMPLETION RECORDS OVER CACHED ROWS
  // The completion ring of ring 1 (eight slots, 256 bytes) starts at the base of table 0. Three
  // records of ring 1 land on rows 0 and 1, and once CPL_PI shows them a job of ring 0 reads the
  // rows again. Rows from 32 on hold no record and share no line with one, since a record write
  // may remove the whole line around it.
  task automatic test_rc_write_cpl_record();
    longint base0, delta[4];
    int k, cpl, rows[$];
    longint start;
    rows = '{0, 1, 32, 33, 40, 48, 63};
    set_fast();
    base0 = emb_tbl_prepare(0, FMT_FP32, 16, 64, 64, 0, 0, 0, 0);
    table_write(0);
    table_cfg(1, FMT_FP32, 16, 100, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 3, 1);
    wr(ring_reg(1, 'h08), int'(base0));
    wr(ring_reg(1, 'h0C), int'(base0 >> 32));
    commit();
    rc_write_warm(0, 0, rows, "record, table 0");

    for (int i = 0; i < 3; i++) begin
      js_basic(1, 1, 2, 4);
      submit_only(1, k);
    end
    doorbell(1);
    start = cycle;
    do begin
      rd(ring_reg(1, 'h1C), cpl);
      if (cycle - start > 50000) begin
        fail($sformatf("ring 1 CPL_PI reads %0d after 50,000 cycles, 3 expected", cpl & 'hFFFF));
        return;
      end
    end while ((cpl & 'hFFFF) < 3);
    rc_mark_now();
    rc_write_job(0, 0, 1, rows, 0, 0, 0, k);
    doorbell(0);
    wait_done(50000);
    rc_delta(delta);
    rc_write_reached("record, read after CPL_PI", 5, delta);
  endtask

  // RANDOM WRITES OVER LIVE TABLES
  // Five regions carry several table views each. Region 0 holds table 0 (FP32, 64-byte rows) with
  // tables 1, 2, 13 and the swapped table 8 over it, region 1 holds table 3 (FP16, 128-byte rows)
  // with tables 4, 5, 6 and 14, region 2 holds table 7 (256-byte rows) with table 9, region 3 holds
  // table 10, whose rows 0 to 7 take the completion ring of ring 3, and region 4 holds table 11
  // with table 12, updated only by backward jobs. Every round submits random jobs to rings 0 to 3
  // and then waits until CPL_PI shows every record. Within a round the bytes of every row and bag
  // are tracked in 8-byte granules: a granule written by a memory-output job is read only by later
  // jobs of its ring behind a barrier, and a granule read without that order is never written.
  // Bytes that follow a bag up to its stride must still hold their first contents, because the
  // model checks that they were not written, so those are never written at all.
  localparam int RW_RINGS = 4;
  localparam int RW_CPL_RING = 3;
  localparam int RW_REGIONS = 5;
  localparam int RW_BWD_REGION = 4;

  longint rw_tbase[16];
  int     rw_tstride[16];
  int     rw_tbytes[16];
  int     rw_trows[16];
  int     rw_tdim[16];
  int     rw_tregion[16];
  bit     rw_tsource[16];
  longint rw_rlo[RW_REGIONS];
  longint rw_rhi[RW_REGIONS];
  int     rw_views[RW_REGIONS][$];
  int     rw_all_views[$];
  longint rw_cpl_lo;
  int     rw_swap_version;

  // Granule state of the round: absent untouched, -1 read, -2 kept as it is, -3 blocked, else
  // 1 + 256 x ring + position of the writing job in its ring
  int     rw_state[longint];
  bit     rw_dirty[longint];
  int     rw_pos[RW_RINGS];
  int     rw_barrier[RW_RINGS];
  longint rw_wlo[RW_RINGS][$];
  longint rw_whi[RW_RINGS][$];
  bit     rw_wprev[RW_RINGS][$];
  longint rw_prev[$];
  longint rw_cur[$];
  int     rw_bwd_rows[$];

  // counts for the summary
  int     rw_jobs;
  int     rw_mem_jobs;
  int     rw_mem_bags;
  int     rw_mem_over_prev;
  int     rw_back_rows;
  int     rw_back_over_prev;
  int     rw_swaps;
  int     rw_bwd_jobs;
  int     rw_cpl_rounds;

  function automatic bit rw_can_read(input int r, input int p, input bit barrier, input longint lo,
                                     input longint hi);
    int fence = barrier ? p : rw_barrier[r];
    for (longint g = lo >> 3; g <= (hi - 1) >> 3; g++) begin
      int s;
      if (!rw_state.exists(g)) continue;
      s = rw_state[g];
      if (s == -3) return 1'b0;
      if (s > 0 && ((s - 1) / 256 != r || fence <= (s - 1) % 256)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void rw_mark_read(input longint lo, input longint hi);
    for (longint g = lo >> 3; g <= (hi - 1) >> 3; g++)
      if (!rw_state.exists(g)) rw_state[g] = -1;
  endfunction

  function automatic bit rw_can_write(input longint lo, input longint hi);
    for (longint g = lo >> 3; g <= (hi - 1) >> 3; g++)
      if (rw_state.exists(g)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit rw_can_keep(input longint lo, input longint hi);
    for (longint g = lo >> 3; g <= (hi - 1) >> 3; g++) begin
      if (rw_dirty.exists(g)) return 1'b0;
      if (rw_state.exists(g) && rw_state[g] != -1 && rw_state[g] != -2) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void rw_set(input longint lo, input longint hi, input int value);
    for (longint g = lo >> 3; g <= (hi - 1) >> 3; g++) rw_state[g] = value;
  endfunction

  function automatic longint rw_row_lo(input int t, input int row);
    return rw_tbase[t] + longint'(row) * rw_tstride[t];
  endfunction

  task automatic rw_view(input int t, input int region, input int fmt, input int dim,
                         input int stride, input int rows, input int bytes, input bit source);
    if (t != 0 && t != 3 && t != 7 && t != 10 && t != 11)
      void'(emb_tbl_prepare_at(t, rw_rlo[region], fmt, dim, rows, stride, 0));
    table_write(t);
    rw_tbase[t] = rw_rlo[region];
    rw_tstride[t] = stride;
    rw_tbytes[t] = bytes;
    rw_trows[t] = rows;
    rw_tdim[t] = dim;
    rw_tregion[t] = region;
    rw_tsource[t] = source;
    rw_views[region].push_back(t);
    rw_all_views.push_back(t);
  endtask

  task automatic rw_setup();
    rw_rlo[0] = emb_tbl_prepare(0, FMT_FP32, 16, 256, 64, 0, 0, 0, 0);
    rw_rlo[1] = emb_tbl_prepare(3, FMT_FP16, 64, 128, 128, 0, 0, 0, 0);
    rw_rlo[2] = emb_tbl_prepare(7, FMT_FP32, 64, 64, 256, 0, 0, 0, 0);
    rw_rlo[3] = emb_tbl_prepare(10, FMT_FP32, 16, 64, 64, 0, 0, 0, 0);
    rw_rlo[4] = emb_tbl_prepare(11, FMT_FP32, 32, 64, 128, 0, 0, 0, 0);
    rw_rhi[0] = rw_rlo[0] + 256 * 64;
    rw_rhi[1] = rw_rlo[1] + 128 * 128;
    rw_rhi[2] = rw_rlo[2] + 64 * 256;
    rw_rhi[3] = rw_rlo[3] + 64 * 64;
    rw_rhi[4] = rw_rlo[4] + 64 * 128;
    rw_view(0, 0, FMT_FP32, 16, 64, 256, 64, 1);
    rw_view(1, 0, FMT_FP16, 32, 64, 256, 64, 1);
    rw_view(2, 0, FMT_FP32, 24, 128, 128, 96, 1);
    rw_view(13, 0, FMT_BF16, 16, 32, 512, 32, 1);
    rw_swap_version = 0;
    rw_view(8, 0, FMT_FP32, 16, 64, 256, 64, 0);
    rw_view(3, 1, FMT_FP16, 64, 128, 128, 128, 1);
    rw_view(4, 1, FMT_FP32, 32, 128, 128, 128, 1);
    rw_view(5, 1, FMT_INT8, 60, 128, 128, 64, 1);
    rw_view(6, 1, FMT_FP16, 16, 32, 512, 32, 1);
    rw_view(14, 1, FMT_FP32, 20, 128, 128, 80, 1);
    rw_view(7, 2, FMT_FP32, 64, 256, 64, 256, 1);
    rw_view(9, 2, FMT_BF16, 48, 256, 64, 96, 1);
    rw_view(10, 3, FMT_FP32, 16, 64, 64, 64, 1);
    rw_view(11, 4, FMT_FP32, 32, 128, 64, 128, 1);
    rw_view(12, 4, FMT_FP16, 64, 128, 64, 128, 1);
    for (int r = 0; r < RW_RINGS; r++) ring_cfg(r, r == RW_CPL_RING ? 4 : 5, 1 + emb_rand(3));

    // the 16 records of ring 3 cover rows 0 to 7 of table 10
    rw_cpl_lo = rw_rlo[3];
    wr(ring_reg(RW_CPL_RING, 'h08), int'(rw_cpl_lo));
    wr(ring_reg(RW_CPL_RING, 'h0C), int'(rw_cpl_lo >> 32));
    commit();
    for (longint g = rw_cpl_lo >> 3; g < (rw_cpl_lo + 512) >> 3; g++) rw_dirty[g] = 1'b1;
  endtask

  // A row of table t that job p of ring r may read, -1 when none was found. Half of the picks
  // start from a row read in the previous round, so its lines are likely to be in the cache.
  function automatic int rw_pick_row(input int t, input int r, input int p, input bit barrier);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int row = emb_rand(rw_trows[t]);
      if (rw_prev.size() != 0 && emb_rand(2) == 0) begin
        longint a = rw_prev[emb_rand(rw_prev.size())];
        if (a >= rw_tbase[t] && a < rw_tbase[t] + longint'(rw_trows[t]) * rw_tstride[t])
          row = int'((a - rw_tbase[t]) / rw_tstride[t]);
      end
      if (rw_can_read(r, p, barrier, rw_row_lo(t, row), rw_row_lo(t, row) + rw_tbytes[t])) return row;
    end
    return -1;
  endfunction

  task automatic rw_submit(input int r, input int t, input int len, input int rows[$], input bit barrier,
                           input longint out, input int stride, input int ofmt);
    int k, pool = emb_rand(4);
    js_basic(t, rows.size() / len, len, len);
    emb_js_set("barrier", barrier);
    emb_js_set("pool", pool);
    emb_js_set("ofmt", ofmt);
    if (pool == POOL_WSUM) emb_js_set("wflag", 1);
    if (out != 0) begin
      emb_js_set("mem", 1);
      emb_js_set("out", out);
      emb_js_set("ostride", stride);
    end
    foreach (rows[i]) emb_js_force(i, rows[i]);
    submit_only(r, k);
    foreach (rows[i]) begin
      rw_mark_read(rw_row_lo(t, rows[i]), rw_row_lo(t, rows[i]) + rw_tbytes[t]);
      rw_cur.push_back(rw_row_lo(t, rows[i]));
    end
    if (barrier) rw_barrier[r] = rw_pos[r];
    rw_jobs++;
  endtask

  // Forward job on table t, rows from want first
  function automatic bit rw_rows_for(input int t, input int r, input bit barrier, input int want[$],
                                     output int len, output int rows[$]);
    int nbags = 1 + emb_rand(4);
    len = 1 + emb_rand(3);
    rows.delete();
    foreach (want[i])
      if (rows.size() < nbags * len &&
          rw_can_read(r, rw_pos[r], barrier, rw_row_lo(t, want[i]), rw_row_lo(t, want[i]) + rw_tbytes[t]))
        rows.push_back(want[i]);
    while (rows.size() < nbags * len) begin
      int row = rw_pick_row(t, r, rw_pos[r], barrier);
      if (row < 0) break;
      rows.push_back(row);
    end
    if (rows.size() < len) len = rows.size();
    if (len == 0) return 1'b0;
    while (rows.size() % len != 0) void'(rows.pop_back());
    return 1'b1;
  endfunction

  function automatic int rw_any_view(input bit source);
    int t;
    do t = rw_all_views[emb_rand(rw_all_views.size())]; while (source && !rw_tsource[t]);
    return t;
  endfunction

  task automatic rw_read_job(input int r, input int t, input bit barrier, input int want[$], output bit ok);
    int len, rows[$];
    ok = rw_rows_for(t, r, barrier, want, len, rows);
    if (ok) rw_submit(r, t, len, rows, barrier, 0, 0, emb_rand(3));
  endtask

  // Memory-output job of ring r over the rows of a region
  task automatic rw_write_job(input int r, output bit ok);
    int t = rw_any_view(1), ofmt = emb_rand(3), len, rows[$], want[$], region, stride, bag, span, nbags;
    bit barrier = emb_rand(5) == 0, found = 1'b0, over_prev = 1'b0;
    longint out, total;
    ok = rw_rows_for(t, r, barrier, want, len, rows);
    if (!ok) return;
    foreach (rows[i]) rw_mark_read(rw_row_lo(t, rows[i]), rw_row_lo(t, rows[i]) + rw_tbytes[t]);
    nbags = rows.size() / len;
    bag = rw_tdim[t] * (ofmt == 0 ? 4 : 2);
    span = (bag + 63) / 64 * 64;
    stride = emb_rand(2) ? span : span + 64 * (1 + emb_rand(6));
    total = longint'(nbags - 1) * stride + bag;
    region = emb_rand(RW_BWD_REGION);
    for (int attempt = 0; attempt < 12 && !found; attempt++) begin
      over_prev = rw_prev.size() != 0 && emb_rand(10) < 6;
      out = rw_rlo[region] + 64 * longint'(emb_rand(int'((rw_rhi[region] - rw_rlo[region] - total) / 64) + 1));
      if (over_prev) begin
        longint a = rw_prev[emb_rand(rw_prev.size())] & ~longint'(63);
        if (a >= rw_rlo[region] && a + total <= rw_rhi[region]) out = a;
        else over_prev = 1'b0;
      end
      if (out + total > rw_rhi[region]) continue;
      found = 1'b1;
      for (int b = 0; b < nbags && found; b++) begin
        longint lo = out + longint'(b) * stride;
        longint keep = stride < bag + 64 ? stride : bag + 64;
        if (!rw_can_write(lo, lo + bag)) found = 1'b0;
        if (keep > bag && !rw_can_keep(lo + bag, lo + keep)) found = 1'b0;
      end
    end
    if (!found) begin
      rw_submit(r, t, len, rows, barrier, 0, 0, ofmt);
      return;
    end
    for (int b = 0; b < nbags; b++) begin
      longint lo = out + longint'(b) * stride;
      longint keep = stride < bag + 64 ? stride : bag + 64;
      for (longint g = (lo + bag) >> 3; g < (lo + keep) >> 3; g++)
        if (!rw_state.exists(g)) rw_state[g] = -2;
      rw_set(lo, lo + bag, 1 + 256 * r + rw_pos[r]);
      for (longint g = lo >> 3; g <= (lo + bag - 1) >> 3; g++) rw_dirty[g] = 1'b1;
      rw_wlo[r].push_back(lo);
      rw_whi[r].push_back(lo + bag);
      rw_wprev[r].push_back(over_prev);
    end
    rw_submit(r, t, len, rows, barrier, out, stride, ofmt);
    rw_mem_jobs++;
    rw_mem_bags += nbags;
    if (over_prev) rw_mem_over_prev++;
  endtask

  // Barrier job of ring r that reads rows over bytes that the ring wrote in this round
  task automatic rw_back_job(input int r, output bit ok);
    int w = emb_rand(rw_wlo[r].size()), region = -1, t, want[$];
    longint lo = rw_wlo[r][w], hi = rw_whi[r][w];
    ok = 1'b0;
    for (int g = 0; g < RW_REGIONS; g++)
      if (lo >= rw_rlo[g] && lo < rw_rhi[g]) region = g;
    if (region < 0) return;
    t = rw_views[region][emb_rand(rw_views[region].size())];
    for (int row = int'((lo - rw_tbase[t]) / rw_tstride[t]); row < rw_trows[t]; row++) begin
      longint row_lo = rw_row_lo(t, row);
      if (row_lo >= hi) break;
      if (row_lo + rw_tbytes[t] > lo && want.size() < 6 &&
          rw_can_read(r, rw_pos[r], 1'b1, row_lo, row_lo + rw_tbytes[t]))
        want.push_back(row);
    end
    if (want.size() == 0) return;
    want.shuffle();
    rw_back_rows += want.size();
    if (rw_wprev[r][w]) rw_back_over_prev += want.size();
    rw_read_job(r, t, 1'b1, want, ok);
  endtask

  // Backward job of ring 0 on table 11, over rows read in the previous round
  task automatic rw_bwd_job();
    int k, nbags = 1 + emb_rand(3), len = 1 + emb_rand(3);
    rw_bwd_rows.delete();
    for (int i = 0; i < nbags * len; i++) begin
      int row = emb_rand(64);
      if (rw_prev.size() != 0) begin
        longint a = rw_prev[emb_rand(rw_prev.size())];
        if (a >= rw_rlo[RW_BWD_REGION] && a < rw_rhi[RW_BWD_REGION]) row = int'((a - rw_rlo[RW_BWD_REGION]) / 128);
      end
      rw_bwd_rows.push_back(row);
    end
    js_bwd(11, nbags, len, len, emb_rand(2));
    emb_js_set("idx_lo", 0);
    emb_js_set("idx_hi", 64);
    foreach (rw_bwd_rows[i]) emb_js_force(i, rw_bwd_rows[i]);
    submit_only(0, k);
    rw_jobs++;
    rw_bwd_jobs++;
  endtask

  task automatic rw_swap();
    int fmt = rw_swap_version == 0 ? FMT_FP16 : rw_swap_version == 1 ? FMT_BF16 : FMT_FP32;
    rw_swap_version = (rw_swap_version + 1) % 3;
    void'(emb_tbl_prepare_at(8, rw_rlo[0], fmt, fmt == FMT_FP32 ? 16 : 32, 256, 64, 0));
    table_write(8);
    commit();
    rw_swaps++;
  endtask

  task automatic rw_memory();
    cfg_lat_min = 5 + emb_rand(60);
    cfg_lat_max = cfg_lat_min + emb_rand(300);
    cfg_r_stall = emb_rand(30);
    cfg_ar_bp = emb_rand(20);
    cfg_aw_bp = emb_rand(30);
    cfg_w_bp = emb_rand(40);
    cfg_interleave = emb_rand(60);
    cfg_tready = 50 + emb_rand(51);
    cfg_wr_apply_gap = emb_rand(4) == 0 ? 1 + emb_rand(6) : 0;
    emb_mem_lat_clear();
    for (int g = 0; g < RW_REGIONS; g++) begin
      int slow = emb_rand(3);
      if (slow == 1) emb_mem_wlat_rule(rw_rlo[g], rw_rhi[g] + 4096, 2, 100);
      if (slow == 2) emb_mem_wlat_rule(rw_rlo[g], rw_rhi[g] + 4096, 200, 800);
    end
  endtask

  // Every record written and its line gone, as CPL_PI shows
  task automatic rw_quiesce();
    wait_done(300000);
    for (int r = 0; r < RW_RINGS; r++) begin
      int cpl;
      longint start = cycle;
      do begin
        rd(ring_reg(r, 'h1C), cpl);
        if (cycle - start > 20000) begin
          fail($sformatf("ring %0d CPL_PI reads %0d, %0d records expected", r, cpl & 'hFFFF, emb_ring_pi(r)));
          break;
        end
      end while ((cpl & 'hFFFF) != emb_ring_pi(r));
    end
  endtask

  task automatic rw_round(input int round);
    bit cpl_round = round % 2 == 1;
    bit bwd_round = round % 4 == 3;
    bit swap = emb_rand(2) == 1;
    int bwd_pos = 1 + emb_rand(2), left[RW_RINGS], total = 0;
    rw_state.delete();
    rw_prev = rw_cur;
    rw_cur.delete();
    for (int r = 0; r < RW_RINGS; r++) begin
      rw_pos[r] = 0;
      rw_barrier[r] = -1;
      rw_wlo[r].delete();
      rw_whi[r].delete();
      rw_wprev[r].delete();
      left[r] = r == RW_CPL_RING && !cpl_round ? 0 : 4 + emb_rand(7);
      total += left[r];
    end
    rw_memory();
    // The model takes every whole 32-byte write into a completion ring as a record, so no bag is
    // written there, and while ring 3 runs the rows under its records are not read either.
    if (cpl_round) begin
      rw_set(rw_cpl_lo, rw_cpl_lo + 512, -3);
      rw_cpl_rounds++;
    end else begin
      rw_set(rw_cpl_lo, rw_cpl_lo + 512, -2);
    end
    if (bwd_round) rw_set(rw_rlo[RW_BWD_REGION], rw_rhi[RW_BWD_REGION], 1 + bwd_pos);
    else rw_bwd_rows.delete();

    // jobs, drawn ring by ring in a random interleaving
    while (total > 0) begin
      int r, choice, want[$];
      bit ok;
      r = emb_rand(RW_RINGS);
      choice = emb_rand(100);
      want.delete();
      ok = 1'b0;
      if (left[r] == 0) continue;

      // rows that the next round updates or covers with records, read into the cache first
      if (round % 4 == 2 && r == 1 && rw_pos[r] == 0) begin
        for (int i = 0; i < 8; i++) want.push_back(8 * emb_rand(8) + i);
        rw_read_job(r, 12, 1'b0, want, ok);
      end else if (!cpl_round && r == 2 && rw_pos[r] == 0) begin
        for (int i = 0; i < 8; i++) want.push_back(i);
        want.shuffle();
        rw_read_job(r, 10, 1'b0, want, ok);
      end else if (bwd_round && r == 0 && rw_pos[r] == bwd_pos) begin
        rw_bwd_job();
        ok = 1'b1;
      end else if (bwd_round && r == 0 && rw_pos[r] == bwd_pos + 1) begin
        rw_read_job(r, emb_rand(2) ? 12 : 11, 1'b1, rw_bwd_rows, ok);
      end else if (choice < 40) begin
        rw_write_job(r, ok);
      end else if (choice < 65 && rw_wlo[r].size() != 0) begin
        rw_back_job(r, ok);
      end
      if (!ok) rw_read_job(r, rw_any_view(0), emb_rand(5) == 0, want, ok);
      if (ok) rw_pos[r]++;
      left[r]--;
      total--;
    end

    // doorbells in a random order, a commit of table 8 beside them
    fork
      begin
        int order[$];
        for (int r = 0; r < RW_RINGS; r++) order.push_back(r);
        order.shuffle();
        foreach (order[i]) begin
          repeat (emb_rand(200)) @(posedge clk);
          if (rw_pos[order[i]] != 0) doorbell(order[i]);
        end
      end
      if (swap) begin
        repeat (50 + emb_rand(1500)) @(posedge clk);
        rw_swap();
      end
    join
    rw_quiesce();
  endtask

  task automatic test_rc_write_random();
    int rounds = plusarg_int("rw_rounds", 16);
    longint delta[4];
    rw_setup();
    rc_mark_now();
    for (int round = 0; round < rounds; round++) rw_round(round);
    rc_delta(delta);
    $display("random writes: %0d rounds, %0d jobs, %0d memory-output jobs with %0d bags (%0d over rows read in the round before), %0d rows read behind a barrier over written bytes (%0d over rows read in the round before), %0d swaps, %0d backward jobs, %0d rounds of records over table 10",
             rounds, rw_jobs, rw_mem_jobs, rw_mem_bags, rw_mem_over_prev, rw_back_rows, rw_back_over_prev,
             rw_swaps, rw_bwd_jobs, rw_cpl_rounds);
    $display("random writes: %0d hits, %0d misses, %0d merges, %0d bypass", delta[0], delta[1], delta[2], delta[3]);
    $display("METRIC rcw_barrier_rows_over_cached_writes %0d none", rw_back_over_prev);
    if (rw_back_over_prev == 0 || rw_bwd_jobs == 0 || rw_swaps == 0 || delta[0] == 0)
      fail_unreached("rcw_random", "no barrier read of bytes written over rows read in the round before, no backward job, no swap or no hit");
  endtask

  // BACKWARD UPDATE RACING A FILL THROUGH ANOTHER DESCRIPTOR
  // Tables 0 and 1 describe the same 4 KB. Ring 0 runs a backward SGD job on one row of table 0
  // and a barrier job that reads the same bytes through table 1. By default the 128-byte row 4 of
  // table 1 covers rows 8 and 9 of table 0 in one line, starting below the updated row 9, so a row
  // fence that compared start addresses alone would not hold its reads. The update's write is
  // slowed while ring 1 keeps reading a row of table 1 that meets the updated row within its line,
  // so a miss of table 1 after the optimizer's walk could read the old bytes. Ring 1 weights the
  // row by +0 beside another row, so its bags do not depend on the version they saw, which the
  // specification leaves undefined. The barrier job, and a second barrier job once every record is
  // written, write the row of table 1 over the updated bytes to memory and must see the update.
  //
  // The plusarg race_shape names how the row of table 1 meets the watched bytes:
  //   cover   starts below them and ends at or above their end
  //   below   starts below them and ends inside them
  //   above   starts inside them and ends above them
  //   inside  lies wholly inside them at another start
  //   sector  a row of a 16- or 32-byte stride in one of their sectors, sharing none of their bytes
  //
  // The state variant watches the Adagrad state word of the updated row instead. Table 1 then
  // describes the state words of table 0, and its row 0 holds the state word of row 9 at byte 36.
  //
  // The case is reached when a read issued after the update's write address and before the
  // watched write's response returned the old bytes, and no lookup meanwhile was read without
  // allocating, so that read was a line fill. It is also taken as reached when ring 1
  // dispatched at least two bags between the write address and the watched write's response,
  // because a fence that holds those reads until the response leaves no such fill to see.
  longint race_lo;       // watched bytes
  longint race_hi;
  longint race_row_lo;   // updated row, whose write can come before the watched one
  longint race_row_hi;
  longint race_aw_cycle;
  longint race_land_cycle;
  longint race_b_cycle;
  longint race_first_ar;
  longint race_sector_lo; // sectors of the watched bytes
  longint race_sector_hi;
  int     race_port;
  int     race_b_order;  // position of the watched write among the port's writes with AWID 0x02
  int     race_old_beats;
  int     race_new_beats;
  int     race_ars;
  bit     race_run;
  string  race_metric;
  bit [7:0] race_old[256];

  function automatic bit [31:0] race_old_word(input longint addr);
    int i = int'(addr - race_lo);
    return {race_old[i+3], race_old[i+2], race_old[i+1], race_old[i]};
  endfunction

  // Barrier read of one row of table 1 to memory. The test compares the bag with the row itself, so
  // that a stale row fails by its own metric, and the C model leaves the bag alone.
  task automatic race_barrier_job(input int tbl, input int row, input longint out, input int stride,
                                  output int k);
    rc_write_spec(tbl, 1, '{row}, 1, out, stride);
    emb_js_set("own_check", 1);
    submit_only(0, k);
  endtask

  // Compares the barrier bag with the row in memory and counts it when it differs
  task automatic race_check_row(input longint out, input longint addr, input int dim, input string label,
                                inout int stale);
    int first = -1, wrong = -1, old_words = 0;
    for (int e = 0; e < dim; e++) begin
      longint at = addr + 4 * e;
      bit [31:0] want = emb_mem_r32(at), seen = emb_mem_r32(out + 4 * e);
      if (seen != want && wrong < 0) wrong = e;
      if (at >= race_lo && at < race_hi) begin
        if (first < 0) first = e;
        if (seen != want && seen == race_old_word(at)) old_words++;
      end
    end
    $display("race: %s, element 0 expected 0x%08h seen 0x%08h, element %0d (first watched word) expected 0x%08h seen 0x%08h, %0d old words",
             label, emb_mem_r32(addr), emb_mem_r32(out), first, emb_mem_r32(addr + 4 * first),
             emb_mem_r32(out + 4 * first), old_words);
    if (wrong >= 0) begin
      stale++;
      fail_metric(race_metric, $sformatf("%s: element %0d expected 0x%08h, seen 0x%08h, %0d old watched words",
                                         label, wrong, emb_mem_r32(addr + 4 * wrong),
                                         emb_mem_r32(out + 4 * wrong), old_words));
    end
  endtask

  task automatic race_monitor();
    longint burst_addr[NUM_PORTS][$];
    longint burst_at[NUM_PORTS][$];
    int     burst_id[NUM_PORTS][$];
    int     burst_seq[NUM_PORTS][$];
    int     burst_beat[NUM_PORTS][$];
    int     issued[NUM_PORTS][256];
    int     served[NUM_PORTS][256];
    int     writes[NUM_PORTS];
    int     responses[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      writes[p] = 0;
      responses[p] = 0;
      for (int i = 0; i < 256; i++) begin
        issued[p][i] = 0;
        served[p][i] = 0;
      end
    end
    while (race_run) begin
      @(posedge clk);

      // first cycle in which the memory holds new watched bytes
      if (race_aw_cycle >= 0 && race_land_cycle < 0)
        for (longint a = race_lo; a < race_hi; a += 4)
          if (emb_mem_r32(a) != race_old_word(a)) race_land_cycle = cycle;

      for (int p = 0; p < NUM_PORTS; p++) begin
        // R beats of bursts over the watched bytes
        if (m_axi_rvalid[p] === 1'b1 && m_axi_rready[p] === 1'b1) begin
          int id = int'(m_axi_rid[p*AXI_ID_W+:AXI_ID_W]);
          for (int i = 0; i < burst_id[p].size(); i++) begin
            if (burst_id[p][i] != id || burst_seq[p][i] != served[p][id]) continue;
            begin
              longint at = (burst_addr[p][i] & ~longint'(BEAT_BYTES - 1)) + longint'(BEAT_BYTES) * burst_beat[p][i];
              if (at < race_hi && at + BEAT_BYTES > race_lo && race_aw_cycle >= 0 && burst_at[p][i] > race_aw_cycle) begin
                bit old = 1'b1;
                for (longint a = at; a < at + BEAT_BYTES; a++)
                  if (a >= race_lo && a < race_hi &&
                      m_axi_rdata[p*DATA_W+8*int'(a-at)+:8] != race_old[int'(a-race_lo)])
                    old = 1'b0;
                if (old) race_old_beats++;
                else race_new_beats++;
              end
              burst_beat[p][i]++;
              if (m_axi_rlast[p] === 1'b1) begin
                burst_addr[p].delete(i);
                burst_at[p].delete(i);
                burst_id[p].delete(i);
                burst_seq[p].delete(i);
                burst_beat[p].delete(i);
              end
            end
            break;
          end
          if (m_axi_rlast[p] === 1'b1) served[p][id]++;
        end

        // row reads over the watched sectors, counted from the write address to the response
        if (m_axi_arvalid[p] === 1'b1 && m_axi_arready[p] === 1'b1) begin
          int id = int'(m_axi_arid[p*AXI_ID_W+:AXI_ID_W]);
          longint lo = longint'(m_axi_araddr[p*ADDR_W+:ADDR_W]) & ~longint'(BEAT_BYTES - 1);
          longint hi = lo + longint'(BEAT_BYTES) * (int'(m_axi_arlen[p*AXI_LEN_W+:AXI_LEN_W]) + 1);
          if (lo < race_sector_hi && hi > race_sector_lo && !(p == 0 && id >= 'hC0)) begin
            burst_addr[p].push_back(longint'(m_axi_araddr[p*ADDR_W+:ADDR_W]));
            burst_at[p].push_back(cycle);
            burst_id[p].push_back(id);
            burst_seq[p].push_back(issued[p][id]);
            burst_beat[p].push_back(0);
            if (race_aw_cycle >= 0 && race_first_ar < 0) race_first_ar = cycle;
            if (race_aw_cycle >= 0 && race_b_cycle < 0) race_ars++;
          end
          issued[p][id]++;
        end

        // write addresses of the update, from the cycle each is presented
        if (m_axi_awvalid[p] === 1'b1 && m_axi_awid[p*AXI_ID_W+:AXI_ID_W] == 8'h02) begin
          longint lo = longint'(m_axi_awaddr[p*ADDR_W+:ADDR_W]);
          longint hi = lo + longint'(BEAT_BYTES) * (int'(m_axi_awlen[p*AXI_LEN_W+:AXI_LEN_W]) + 1);
          bit watched = lo < race_hi && hi > race_lo;
          if (race_aw_cycle < 0 && (watched || (lo < race_row_hi && hi > race_row_lo))) race_aw_cycle = cycle;
          if (race_port < 0 && watched) begin
            race_port = p;
            race_b_order = writes[p] + 1;
          end
          if (m_axi_awready[p] === 1'b1) writes[p]++;
        end

        // AXI returns the responses of one ID in order
        if (m_axi_bvalid[p] === 1'b1 && m_axi_bready[p] === 1'b1 && m_axi_bid[p*AXI_ID_W+:AXI_ID_W] == 8'h02) begin
          responses[p]++;
          if (p == race_port && responses[p] == race_b_order) race_b_cycle = cycle;
        end
      end
    end
  endtask

  // Bag of row (weight +0) and other (weight 1.0) through table 1 on ring 1
  task automatic race_read(input int row, input int other);
    int k;
    longint weights;
    js_basic(1, 1, 2, 2);
    emb_js_set("pool", POOL_WSUM);
    emb_js_set("wflag", 1);
    emb_js_force(0, row);
    emb_js_force(1, other);
    submit_only(1, k);
    weights = emb_job_field(1, k, "wgt");
    emb_mem_w32(weights, 0);
    emb_mem_w32(weights + 4, 'h3F80_0000);
    doorbell(1);
  endtask

  task automatic race_feed(input int row, input int other);
    int pending;
    ring_pending(1, pending);
    if (pending < 12) race_read(row, other);
    repeat (20) @(posedge clk);
  endtask

  // Geometry of the shape, within one line
  function automatic bit race_shape_ok(input string shape, input longint lo, input longint hi,
                                       input int stride);
    bit ok = 1'b0;
    if (shape == "cover") ok = lo < race_lo && hi >= race_hi;
    else if (shape == "below") ok = lo < race_lo && hi > race_lo && hi < race_hi;
    else if (shape == "above") ok = lo > race_lo && lo < race_hi && hi > race_hi;
    else if (shape == "inside") ok = lo > race_lo && hi <= race_hi;
    else if (shape == "sector")
      ok = (stride == 16 || stride == 32) && (hi <= race_lo || lo >= race_hi) && lo < race_sector_hi &&
           hi > race_sector_lo;
    return ok && (lo >> 8) == (race_lo >> 8) && ((hi - 1) >> 8) == ((race_hi - 1) >> 8);
  endfunction

  // The write is slowed in one of three ways, taken from the seed: write data held for race_window
  // cycles (mode 0), write beats landing one every race_gap cycles behind the bags of a
  // memory-output job of ring 2 (mode 1), or the write address held for race_window cycles (mode 2)
  task automatic race_test(input bit on_state);
    int mode = plusarg_int("race_mode", seed % 3);
    int window = plusarg_int("race_window", 800);
    int gap = plusarg_int("race_gap", 60);
    int dim = plusarg_int("race_dim", 16);
    int stride = plusarg_int("race_stride", 64);
    int alias_stride = plusarg_int("race_alias_stride", on_state ? 64 : 128);
    int alias_dim = plusarg_int("race_alias_dim", on_state ? 16 : 32);
    int row = plusarg_int("race_row", 9), alias_row, alias_other, check_row, k, kb, kf, rows[$], ci, ci_start,
        ci_held, dispatched;
    int out_stride = (4 * alias_dim + 63) / 64 * 64;
    string shape = "cover";
    bit reached_old, reached_held;
    int stale = 0;
    longint base0, alias_base, start, window_end, window_delta[4], delta[4], alias_lo, alias_hi, check_addr, out;
    void'($value$plusargs("race_shape=%s", shape));
    set_fast();
    cfg_lat_min = 5;
    cfg_lat_max = 12;
    cfg_r_stall = 0;
    cfg_w_bp = 0;
    race_metric = on_state ? "stale_state_rows" : "w6_stale_rows";
    base0 = emb_tbl_prepare(0, FMT_FP32, dim, 4096 / stride, stride, 0, 0, 0, 0);
    table_write(0);
    table_cfg(2, FMT_FP32, 16, 64, 64, 0, 0, 0);
    alias_base = base0;
    if (on_state) begin
      commit();
      alias_base = emb_bwd_state_addr(0, 0);
    end
    void'(emb_tbl_prepare_at(1, alias_base, FMT_FP32, alias_dim, 4096 / alias_stride, alias_stride, 0));
    table_write(1);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 5, 1);
    ring_cfg(2, 4, 1);
    commit();

    // rows and their geometry
    race_row_lo = emb_row_addr(0, row);
    race_row_hi = race_row_lo + 4 * dim;
    race_lo = on_state ? emb_bwd_state_addr(0, row) : race_row_lo;
    race_hi = on_state ? race_lo + 4 : race_row_hi;
    race_sector_lo = race_lo & ~longint'(63);
    race_sector_hi = (race_hi + 63) & ~longint'(63);
    alias_row = plusarg_int("race_alias_row", int'(race_lo - alias_base) / alias_stride);
    alias_lo = emb_row_addr(1, alias_row);
    alias_hi = alias_lo + 4 * alias_dim;
    check_row = shape == "sector" ? int'(race_lo - alias_base) / alias_stride : alias_row;
    check_addr = emb_row_addr(1, check_row);
    alias_other = (2560 + alias_stride - 1) / alias_stride;
    while (((alias_other * alias_stride) >> 8) != ((alias_other * alias_stride + 4 * alias_dim - 1) >> 8))
      alias_other++;
    $display("race: shape %s, table 0 row %0d at 0x%0h, %0d bytes, watched bytes 0x%0h to 0x%0h, table 1 row %0d at 0x%0h, %0d bytes, barrier jobs on table 1 row %0d at 0x%0h",
             shape, row, race_row_lo, race_row_hi - race_row_lo, race_lo, race_hi, alias_row, alias_lo,
             alias_hi - alias_lo, check_row, check_addr);
    if (!race_shape_ok(shape, alias_lo, alias_hi, alias_stride) || check_addr >= race_hi ||
        check_addr + 4 * alias_dim <= race_lo) begin
      fail($sformatf("race: table 1 row %0d at 0x%0h to 0x%0h is not of shape %s against the watched bytes at 0x%0h to 0x%0h in one line, or table 1 row %0d shares no byte with them",
                     alias_row, alias_lo, alias_hi, shape, race_lo, race_hi, check_row));
      return;
    end

    // Rows of a 16- or 32-byte stride may be read without allocating, so they are read three times
    // and not checked
    rows = '{alias_row, alias_other};
    if (shape != "sector") begin
      rc_write_warm(1, 1, rows, "race, table 1");
    end else begin
      for (int pass = 0; pass < 3; pass++) begin
        rc_mark_now();
        rc_write_job(1, 1, 1, rows, 0, 0, 0, k);
        doorbell(1);
        wait_done(50000);
        rc_delta(delta);
        $display("race, table 1: read %0d of 2 rows, %0d hits, %0d misses, %0d merges, %0d bypass", pass,
                 delta[0], delta[1], delta[2], delta[3]);
      end
    end

    out = emb_alloc(2 * out_stride, 4096);
    emb_region_noise(out, 2 * out_stride);
    for (int i = 0; i < race_hi - race_lo; i++) race_old[i] = 8'(emb_mem_r32(race_lo + (i & ~3)) >> (8 * (i % 4)));
    race_aw_cycle = -1;
    race_land_cycle = -1;
    race_b_cycle = -1;
    race_first_ar = -1;
    race_port = -1;
    race_b_order = 0;
    race_old_beats = 0;
    race_new_beats = 0;
    race_ars = 0;
    race_run = 1'b1;
    fork
      race_monitor();
    join_none

    // slowed writes
    if (mode == 0) begin
      cfg_w_bp = 100;
    end else if (mode == 2) begin
      cfg_aw_bp = 100;
    end else begin
      cfg_wr_apply_gap = gap;
      js_basic(2, 64, 1, 1);
      emb_js_set("mem", 1);
      submit_only(2, k);
      doorbell(2);
    end

    // update and barrier read
    js_bwd(0, 1, 1, 1, on_state ? 1 : 0);
    emb_js_set("idx_lo", row);
    emb_js_set("idx_hi", row + 1);
    emb_js_force(0, row);
    submit_only(0, kb);
    race_barrier_job(1, check_row, out, out_stride, kf);
    doorbell(0);
    start = cycle;
    while (race_aw_cycle < 0 && cycle - start < 20000) @(posedge clk);
    if (race_aw_cycle < 0) begin
      cfg_w_bp = 20;
      cfg_aw_bp = 10;
      cfg_wr_apply_gap = 0;
      race_run = 1'b0;
      fail("the update's write address was not seen within 20,000 cycles");
      return;
    end

    // reads through table 1 until the watched bytes land, and ring 1's dispatches before the response
    rc_mark_now();
    rd(ring_reg(1, 'h18), ci_start);
    ci_held = ci_start;
    while (mode != 1 ? cycle < race_aw_cycle + window : race_land_cycle < 0 && cycle - race_aw_cycle < 20000) begin
      race_feed(alias_row, alias_other);
      if (race_b_cycle < 0) begin
        rd(ring_reg(1, 'h18), ci);
        if (race_b_cycle < 0) ci_held = ci;
      end
    end
    rc_delta(window_delta);
    window_end = cycle;
    dispatched = (ci_held - ci_start) & 'hFFFF;
    cfg_w_bp = 20;
    cfg_aw_bp = 10;
    wait_done(100000);
    cfg_wr_apply_gap = 0;
    race_run = 1'b0;
    $display("race: mode %0d, write address from %0d, watched write on port %0d, watched bytes landed at %0d, write response at %0d; reads through table 1 until %0d: %0d hits, %0d misses, %0d merges, %0d bypass; %0d bags of ring 1 dispatched before the response; %0d reads of the watched sectors before the response, the first after the write address at %0d, beats %0d old, %0d new",
             mode, race_aw_cycle, race_port, race_land_cycle, race_b_cycle, window_end, window_delta[0],
             window_delta[1], window_delta[2], window_delta[3], dispatched, race_ars,
             race_first_ar, race_old_beats, race_new_beats);
    $display("METRIC race_old_beats_after_walk %0d none", race_old_beats);
    $display("METRIC race_reads_before_response %0d none", race_ars);
    reached_old = !(race_old_beats == 0 || window_delta[3] != 0 || race_first_ar < 0 || race_b_cycle < 0 ||
                    race_first_ar >= race_b_cycle);
    reached_held = dispatched >= 2 && race_b_cycle >= 0 && race_land_cycle >= 0;
    if (reached_old) $display("race: the case was reached, a fill after the write address returned the old bytes");
    if (reached_held) $display("race: the case was reached, ring 1 read the row while the write was in flight");

    // barrier read once every record is written
    wait_records(0);
    wait_records(1);
    race_check_row(out, check_addr, alias_dim, "barrier job behind the update", stale);
    rc_mark_now();
    race_barrier_job(1, check_row, out + out_stride, out_stride, kf);
    doorbell(0);
    wait_done(50000);
    rc_delta(delta);
    $display("race: barrier read after the records: %0d hits, %0d misses, %0d merges, %0d bypass", delta[0],
             delta[1], delta[2], delta[3]);
    race_check_row(out + out_stride, check_addr, alias_dim, "barrier job after the records", stale);
    $display("METRIC %s %0d 0", race_metric, stale);

    // A stale barrier row shows that a fill of the old bytes was installed after the walk
    if (!reached_old && !reached_held && stale == 0)
      fail_unreached("race", "ring 1 neither read the old bytes by a fill nor dispatched two bags between the update's write address and the watched write's response");
  endtask

  task automatic test_rc_write_bwd_race();
    race_test(1'b0);
  endtask

  task automatic test_rc_write_state_race();
    race_test(1'b1);
  endtask
