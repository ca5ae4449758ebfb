  // WRITE STEPS
  int rc_write_pieces_per_row;

  // Forward job with bags of len rows each, bag b reading rows[len*b] onwards. The bags go to
  // memory at out with the given stride, or to the stream when out is 0.
  task automatic rc_write_job(input int r, input int tbl, input int len, input int rows[$],
                              input bit barrier, input longint out, input int stride, output int k);
    js_basic(tbl, rows.size() / len, len, len);
    emb_js_set("barrier", barrier);
    if (out != 0) begin
      emb_js_set("mem", 1);
      emb_js_set("out", out);
      emb_js_set("ostride", stride);
    end
    foreach (rows[i]) emb_js_force(i, rows[i]);
    submit_only(r, k);
  endtask

  // Reads the rows until two passes in a row hit throughout. The first pass must find none of
  // them in the cache. Rows that share a line with one whose fill is in flight may be read without
  // allocating on that pass, and the later passes install them.
  task automatic rc_write_warm(input int r, input int tbl, input int rows[$], input string label);
    longint delta[4], pieces = 0;
    int k, settled = 0, pass;
    for (pass = 0; pass < 12 && settled < 2; pass++) begin
      rc_mark_now();
      rc_write_job(r, tbl, 1, rows, 0, 0, 0, k);
      doorbell(r);
      wait_done(50000);
      rc_delta(delta);
      if (pass == 0) begin
        pieces = delta[0] + delta[1] + delta[2] + delta[3];
        $display("%s: first read of %0d rows, %0d hits, %0d misses, %0d merges, %0d bypass", label,
                 rows.size(), delta[0], delta[1], delta[2], delta[3]);
        if (delta[0] != 0 || delta[1] == 0 || pieces % rows.size() != 0) begin
          fail($sformatf("%s: the first read hit or allocated nothing, the case was not reached", label));
          return;
        end
        rc_write_pieces_per_row = int'(pieces / rows.size());
      end else begin
        settled = delta[0] == pieces ? settled + 1 : 0;
      end
    end
    if (settled < 2) fail($sformatf("%s: the rows still missed after %0d passes, the case was not reached", label, pass));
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
  // ways, so its rows take no line from table 2.
  task automatic test_rc_write_wide_bag();
    longint base2, delta[4];
    int k, rows[$], sources[$];
    rows = '{0, 1, 31, 32, 62, 63, 64, 65, 100, 126, 127, 128, 129, 140, 159};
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
