  // SHARED STEPS
  function automatic int plusarg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task automatic js_basic(input int tbl, input int nbags, input int len_min, input int len_max);
    emb_js_clear();
    emb_js_set("table", tbl);
    emb_js_set("nbags", nbags);
    emb_js_set("len_min", len_min);
    emb_js_set("len_max", len_max);
  endtask

  task automatic wait_ci(input int r, input int value);
    int ci;
    longint start = cycle;
    do begin
      rd(ring_reg(r, 'h18), ci);
      if (cycle - start > 50000) begin
        fail($sformatf("ring %0d CI stayed at %0d, waiting for %0d", r, ci, value));
        return;
      end
    end while ((ci & 'hFFFF) < value);
  endtask

  task automatic wait_int(input int bit_index, input longint limit);
    int status;
    longint start = cycle;
    do begin
      rd('h018, status);
      if (cycle - start > limit) begin
        fail($sformatf("INT_STATUS bit %0d not set after %0d cycles", bit_index, limit));
        return;
      end
    end while (!status[bit_index]);
  endtask

  task automatic ring_pending(input int r, output int pending);
    int size_entries = 1 << emb_ring_word(r, 4);
    pending = size_entries - emb_ring_space(r);
  endtask

  // SMOKE
  task automatic test_regs();
    int status, value;
    int segcap_dims[4] = '{4, 100, 128, 1024};
    rd('h000, value);
    if (value != 32'h454D_4231) fail($sformatf("ID reads 0x%08h", value));
    rd('h004, value);
    if (value != (NUM_PORTS | (LANES << 8) | (NUM_TABLES << 16) | (NUM_RINGS << 24)))
      fail($sformatf("BUILD reads 0x%08h", value));
    rd('h050, value);
    if (value != 32'h0000_0100) fail($sformatf("VERSION reads 0x%08h, expected 1.0", value));
    begin
      bit err;
      apb.read('h054, value, err);
      if (!err) fail("read of an undefined address without PSLVERR");
    end
    rd('h04C, value);
    if (value != 16) fail($sformatf("BWD_READ_LIMIT reads %0d after reset, expected 16", value));
    wr('h04C, -1);
    rd('h04C, value);
    if (value != 'h3FF) fail($sformatf("BWD_READ_LIMIT reads 0x%08h after writing all ones", value));
    wr('h04C, 16);
    wr_refused('h000, 1);
    wr_refused('h010, 1);
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    commit();
    wr_refused(ring_reg(0, 'h00), emb_ring_word(0, 0));
    wr_refused(ring_reg(0, 'h10), 4);
    rd(table_reg(0, 2) + 'h1000, value);
    if (value != 1000) fail($sformatf("active ROWS of table 0 reads %0d", value));
    rd('h00C, value);
    if (value != 0) fail("COMMIT reads non-zero");
    foreach (segcap_dims[i]) begin
      int dim = segcap_dims[i], chunks = (dim + LANES - 1) / LANES, want;
      want = 16384 / (LANES * chunks);
      if (want > 512) want = 512;
      wr('h040, dim);
      rd('h044, value);
      if (value != want) fail($sformatf("SEGCAP for dimension %0d reads %0d, expected %0d", dim, value, want));
    end
  endtask

  task automatic test_smoke();
    int status;
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    commit();

    js_basic(0, 4, 1, 6);
    submit(0);
    wait_done(50000);

    emb_js_set("mem", 1);
    emb_js_set("irq", 1);
    wr('h01C, 1);
    submit(0);
    wait_done(50000);
    for (int i = 0; i < 200 && irq !== 1'b1; i++) @(posedge clk);
    if (irq !== 1'b1) fail("irq low after a completion with the IRQ flag");
    rd('h018, status);
    if (!status[0]) fail($sformatf("INT_STATUS 0x%08h without the ring 0 completion bit", status));
    wr('h018, 1);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq still high after INT_STATUS was cleared");
    wr('h01C, 0);
  endtask

  // FORMATS
  task automatic test_formats();
    int dims[4] = '{4, 64, 128, 1024};
    int table_count = NUM_TABLES < 20 ? NUM_TABLES : 20;
    int table_fmt[64];
    int table_dim[64];
    set_fast();
    for (int t = 0; t < table_count; t++) begin
      int fmt = t % 5;
      int dim = dims[(t / 5 + seed + emb_rand(2)) % 4];
      int scale = (t / 5 + seed) % 2;
      int stride = emb_rand(3) == 0 ? -1 - emb_rand(2) : 0;
      int mix = (t % 4 == 3) ? 1 : 0;
      if (dim == 4 && emb_rand(2) == 0) dim = 4 + emb_rand(61);
      table_fmt[t] = fmt;
      table_dim[t] = dim;
      table_cfg(t, fmt, dim, 200 + emb_rand(3000), stride, scale, 0, mix);
    end
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 2);
    commit();

    for (int fmt = 0; fmt < 5; fmt++) begin
      for (int pool = 0; pool < 4; pool++) begin
        for (int ofmt = 0; ofmt < 3; ofmt++) begin
          int t, dim;
          do t = emb_rand(table_count); while (table_fmt[t] != fmt);
          dim = table_dim[t];
          js_basic(t, 1 + emb_rand(4), 0, dim >= 512 ? 4 : 9);
          emb_js_set("empty_pct", 10);
          emb_js_set("pool", pool);
          emb_js_set("ofmt", ofmt);
          emb_js_set("idx64", emb_rand(2));
          emb_js_set("wflag", pool == 1 ? 1 : emb_rand(2));
          emb_js_set("wmix", emb_rand(4) == 0);
          emb_js_set("repeat_pct", 10);
          emb_js_set("off0", emb_rand(3) == 0 ? emb_rand(50) : 0);
          if (emb_rand(4) == 0) begin
            emb_js_set("mem", 1);
            emb_js_set("ostride", (emb_rand(2) + 1) * 4096);
          end
          submit(emb_rand(2));
        end
      end
    end
    wait_done(400000);
  endtask

  // CORNERS
  task automatic test_corners();
    longint row_addr, addr;
    int k, status, beat_bytes = DATA_W / 8;
    int f32_vals[8] = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0001, 32'h3F80_0000,
                        32'hBF80_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h0000_0003};
    set_fast();
    table_cfg(0, FMT_FP32, 64, 1000, 0, 0, 0, 0);   // zero policy
    table_cfg(1, FMT_FP32, 64, 1000, 0, 0, 1, 0);   // fault policy
    table_cfg(2, FMT_FP16, 32, 500, 0, 0, 0, 1);    // special values
    table_cfg(3, FMT_INT8, 64, 500, 0, 0, 0, 1);    // subnormal FP16 scales
    table_cfg(4, FMT_INT8, 33, 500, 0, 1, 0, 1);    // subnormal FP32 scales
    table_cfg(5, FMT_FP32, 16, 8, 0, 0, 0, 1);      // directed rows
    table_cfg(6, FMT_INT4, 31, 500, 0, 0, 0, 1);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 2, 1);
    commit();

    // directed rows: +0, -0, NaN, mixed
    for (int e = 0; e < 16; e++) begin
      emb_mem_w32(emb_row_addr(5, 0) + 4 * e, 32'h0000_0000);
      emb_mem_w32(emb_row_addr(5, 1) + 4 * e, 32'h8000_0000);
      emb_mem_w32(emb_row_addr(5, 2) + 4 * e, e[0] ? 32'hFFC0_0001 : 32'h7F80_0001);
      emb_mem_w32(emb_row_addr(5, 3) + 4 * e, f32_vals[e%8]);
    end

    // max and sum over NaN, -0 and +0
    for (int pool = 0; pool < 4; pool += 3) begin
      int patterns[18] = '{0, 1, 2, 1, 0, 2, 2, 0, 1, 1, 1, 0, 3, 0, 1, 0, 3, 2};
      for (int ofmt = 0; ofmt < 3; ofmt++) begin
        js_basic(5, 6, 3, 3);
        emb_js_set("pool", pool);
        emb_js_set("ofmt", ofmt);
        for (int i = 0; i < 18; i++) emb_js_force(i, patterns[i]);
        submit(0);
      end
    end

    // empty bags, repeated rows, special values, quantized rows with subnormal scales
    for (int t = 0; t < 7; t++) begin
      if (t == 1 || t == 5) continue;
      for (int pool = 0; pool < 4; pool++) begin
        js_basic(t, 6, 0, 6);
        emb_js_set("empty_pct", 30);
        emb_js_set("repeat_pct", 40);
        emb_js_set("pool", pool);
        emb_js_set("wflag", pool == 1);
        emb_js_set("ofmt", emb_rand(3));
        submit(0);
      end
    end
    wait_done(200000);

    corner_read_error_part();

    // out-of-range indices under both policies
    js_basic(0, 5, 1, 6);
    emb_js_set("oor_pct", 25);
    submit(0);
    js_basic(1, 4, 5, 5);
    emb_js_force(6, -5);
    submit(0);
    js_basic(1, 4, 5, 5);
    emb_js_force(12, 1000);
    emb_js_set("idx64", 1);
    submit(0);
    wait_done(100000);

    // control read errors: index, offset, weight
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
    js_basic(0, 3, 4, 4);
    emb_js_set("pool", 1);
    emb_js_set("wflag", 1);
    submit_only(0, k);
    addr = emb_job_field(0, k, "wgt") + 4 * 6;
    emb_mem_err_rule(addr, addr + 4, 2, 0);
    doorbell(0);
    wait_done(100000);

    // write error on one bag of a memory-output job
    js_basic(0, 4, 2, 4);
    emb_js_set("mem", 1);
    emb_js_set("ostride", 4096);
    submit_only(0, k);
    addr = emb_job_field(0, k, "out") + 2 * 4096;
    emb_mem_err_rule(addr, addr + 64, 2, 1);
    doorbell(0);
    wait_done(100000);

    // dispatch checks and offsets that decrease
    js_basic(0, 2, 2, 2);
    emb_js_set("op", 0);
    submit(0);
    js_basic(0, 2, 2, 2);
    emb_js_set("op", 2);
    submit(0);
    js_basic(0, 2, 2, 2);
    emb_js_set("op", 7);
    submit(0);
    js_basic(NUM_TABLES - 1, 2, 2, 2);
    submit(0);
    for (int m = 1; m <= 4; m++) begin
      js_basic(0, 2, 2, 2);
      emb_js_set("misalign", m);
      emb_js_set("mem", m >= 3);
      submit(0);
    end
    js_basic(0, 2, 2, 2);
    emb_js_set("pool", 1);
    submit(0);
    js_basic(0, 2, 2, 2);
    emb_js_set("ofmt", 3);
    submit(0);
    js_basic(0, 5, 2, 4);
    emb_js_set("bad_offsets", 3);
    submit(0);
    js_basic(0, 5, 2, 4);
    emb_js_set("idx64", 1);
    emb_js_set("big_offset", 2);
    submit(0);
    wait_done(100000);

    // an error injected by count on one burst of the last port
    cfg_err_port = NUM_PORTS - 1;
    cfg_err_beat = 0;
    cfg_err_resp = 2;
    cfg_err_burst = 40;
    for (int i = 0; i < 6; i++) begin
      js_basic(0, 4, 4, 8);
      emb_js_set("pool", emb_rand(4));
      emb_js_set("wflag", 1);
      submit(0);
    end
    wait_done(100000);
    cfg_err_burst = 0;

    // command fetch error stops the ring, resume fetches the command again
    wr('h01C, 1 << 9);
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
    if (irq !== 1'b1) fail("irq low with the enabled fetch error cause set");
    drain_errlog();
    emb_mem_err_clear();
    wr('h018, 1 << 9);
    wr('h01C, 0);
    wr(ring_reg(1, 'h28), 4);
    wait_done(50000);
    rd(ring_reg(1, 'h2C), status);
    if (status[0] || status[2]) fail($sformatf("RSTATUS 0x%0h after resume", status));
  endtask

  // ERROR LOG: COMMAND FETCH ERROR
  // Out-of-range indices first fill the log with records that carry a bag and an index position.
  // A command fetch error then follows, and its record is read here rather than by the poller.
  task automatic test_errlog_fetch_error();
    int k, level, d0, d1, d2, d3, seen = 0;
    longint addr;
    errlog_poll = 1'b0;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 2, 1);
    commit();
    js_basic(0, 4, 4, 8);
    emb_js_set("oor_pct", 30);
    submit(0);
    wait_done(50000);
    drain_errlog();

    wr('h01C, 1 << 9);
    js_basic(0, 2, 2, 2);
    submit_only(1, k);
    addr = emb_cmd_addr(1, k);
    emb_mem_err_rule(addr, addr + 64, 2, 0);
    emb_expect_rec(7, 1, k);
    doorbell(1);
    wait_int(9, 20000);
    for (int i = 0; i < 100; i++) begin
      rd('h020, level);
      if (level != 0) break;
    end
    for (int i = 0; i < level; i++) begin
      rd('h028, d0);
      rd('h02C, d1);
      rd('h030, d2);
      rd('h034, d3);
      wr('h038, 1);
      emb_errrec(d0, d1, d2, d3);
      if ((d0 & 'hFF) != 7) continue;
      seen++;
      if (d0[23:8] != 'h0010 || d1 != 0 || d2 != k || d3 != 0)
        fail($sformatf("fetch error record %08h %08h %08h %08h, ring 1 and command %0d with tag, table, cookie and word 3 zero expected",
                       d0, d1, d2, d3, k));
    end
    if (seen != 1) fail($sformatf("%0d command fetch error records in the log, one expected", seen));

    emb_mem_err_clear();
    wr('h018, 1 << 9);
    wr('h01C, 0);
    wr(ring_reg(1, 'h28), 4);
    wait_done(50000);
    errlog_poll = 1'b1;
  endtask

  // CORNER: READ ERROR
  // A read error on the third beat of a row in mid-bag, the row repeated later in the bag and in a
  // later job. Tables 0 (zero policy) and 1 (fault policy) are FP32 rows of dimension 64.
  task automatic corner_read_error_part();
    longint row_addr;
    int beat_bytes = DATA_W / 8;

    // zero policy, SLVERR
    row_addr = emb_row_addr(0, 77);
    emb_mem_err_rule(row_addr + 2 * beat_bytes, row_addr + 2 * beat_bytes + 1, 2, 0);
    js_basic(0, 3, 5, 5);
    emb_js_force(7, 77);
    emb_js_force(9, 77);
    emb_js_force(12, 77);
    submit(0);
    js_basic(0, 2, 4, 4);
    emb_js_force(0, 77);
    emb_js_force(6, 77);
    emb_js_set("pool", 2);
    submit(0);

    // fault policy, DECERR
    row_addr = emb_row_addr(1, 55);
    emb_mem_err_rule(row_addr + 2 * beat_bytes, row_addr + 2 * beat_bytes + 1, 3, 0);
    js_basic(1, 3, 5, 5);
    emb_js_force(7, 55);
    emb_js_force(9, 55);
    submit(0);
    js_basic(1, 3, 4, 4);
    emb_js_force(5, 55);
    emb_js_set("pool", 3);
    submit(0);
    wait_done(100000);
    emb_mem_err_clear();
  endtask

  task automatic test_corner_read_error();
    set_fast();
    table_cfg(0, FMT_FP32, 64, 1000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 64, 1000, 0, 0, 1, 0);
    ring_cfg(0, 6, 1);
    commit();
    corner_read_error_part();
  endtask

  // RINGS
  task automatic test_rings();
    int first, n0, n1, k, ci0, ci1, status, last0;
    int run_tid, run_length, run_count, skips;
    longint t4_base;
    set_fast();
    cfg_lat_max = 200;
    cfg_tready = 50;
    table_cfg(0, FMT_FP16, 64, 2000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 32, 2000, 0, 0, 0, 0);
    table_cfg(2, FMT_FP32, 64, 64, 256, 0, 0, 0);
    t4_base = emb_tbl_prepare(4, FMT_FP16, 128, 4096, 0, 0, 0, 0, 0);
    table_write(4);
    emb_mem_lat_rule(t4_base, t4_base + 4096 * 256 + 4096, 800, 1200);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();

    rings_two_stream_part(12);

    // weighted round-robin, weights 1 and 3
    // Jobs are one bag of 64 rows, so each takes longer to expand than a command fetch and both
    // rings keep their next command fetched. With 16 rows the weight-3 ring ran out of fetched
    // commands and was skipped, and the share followed the fetch latency instead of the weights.
    cfg_lat_max = 40;
    cfg_tready = 100;
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    wr(ring_reg(1, 'h20), 1 | (3 << 8));
    commit();
    rd(ring_reg(1, 'h24), status);
    if (status[15:0] != 16'h0301) fail($sformatf("ring 1 active CTRL reads 0x%0h after the commit", status));
    first = emb_stream_bags();
    for (int i = 0; i < 24; i++) begin
      js_basic(0, 1, 64, 64);
      submit_only(0, k);
      js_basic(1, 1, 64, 64);
      submit_only(1, k);
    end
    doorbell(0);
    doorbell(1);
    wait_done(200000);
    n0 = 0;
    n1 = 0;
    run_tid = -1;
    run_length = 0;
    run_count = 0;
    skips = 0;
    for (int s = first + 4; s < first + 48; s++) begin
      int tid = emb_stream_tid(s);
      if (tid == 0) n0++;
      else n1++;

      // turns of a ring other than its weight, whole turns only
      if (tid != run_tid) begin
        if (run_count > 0 && run_length != (run_tid == 0 ? 1 : 3)) skips++;
        if (run_tid >= 0) run_count++;
        run_tid = tid;
        run_length = 0;
      end
      run_length++;
      if (n0 == 20 || n1 == 20) break;
    end
    $display("METRIC wrr_share_ring1_over_ring0 %0.2f 3.00", real'(n1) / real'(n0 ? n0 : 1));
    $display("METRIC wrr_turns_off_weight %0d none", skips);
    if (n0 == 0 || real'(n1) / real'(n0) < 2.5 || real'(n1) / real'(n0) > 3.5)
      fail($sformatf("weighted round-robin 1:3 gave %0d:%0d", n0, n1));
    wr(ring_reg(1, 'h20), 1 | (1 << 8));
    commit();

    // barrier: job B reads what job A wrote
    begin
      longint t2_base = emb_row_addr(2, 0), out;
      int ka;
      emb_mem_lat_rule(t2_base, t2_base + 64 * 256 + 4096, 600, 800);
      js_basic(2, 8, 4, 4);
      emb_js_set("mem", 1);
      emb_js_set("ostride", 256);
      submit_only(0, ka);
      out = emb_job_field(0, ka, "out");
      void'(emb_tbl_prepare_at(3, out, FMT_FP32, 64, 8, 256, 0));
      table_write(3);
      commit();
      js_basic(3, 8, 1, 3);
      emb_js_set("barrier", 1);
      submit_only(0, k);
      doorbell(0);
      wait_done(100000);
    end

    // drain of ring 0 while ring 1 runs
    cfg_lat_min = 50;
    cfg_lat_max = 300;
    for (int i = 0; i < 10; i++) begin
      js_basic(0, 4, 4, 8);
      submit_only(0, k);
      js_basic(1, 4, 4, 8);
      submit_only(1, k);
    end
    doorbell(0);
    doorbell(1);
    repeat (1500) @(posedge clk);
    wr(ring_reg(0, 'h28), 1);
    rd(ring_reg(0, 'h2C), status);
    if (!status[0]) fail("RSTATUS.stopped clear right after a drain");
    wait_int(16, 50000);
    rd(ring_reg(0, 'h18), ci0);
    rd(ring_reg(1, 'h18), ci1);
    repeat (2000) @(posedge clk);
    rd(ring_reg(0, 'h18), status);
    if (status != ci0) fail($sformatf("drained ring 0 dispatched: CI %0d then %0d", ci0, status));
    wr('h018, 1 << 16);
    wr(ring_reg(0, 'h28), 4);
    wait_done(200000);

    // abort of ring 0 in mid-bag while ring 1 keeps running
    for (int i = 0; i < 6; i++) begin
      js_basic(4, 6, 12, 16);
      emb_js_set("pool", emb_rand(4));
      emb_js_set("wflag", 1);
      submit_only(0, k);
      js_basic(0, 4, 4, 8);
      submit_only(1, k);
    end
    last0 = k;
    doorbell(0);
    doorbell(1);
    repeat (1400) @(posedge clk);
    emb_ring_abort_ok(0, 1);
    wr(ring_reg(0, 'h28), 2);
    emb_watch(t4_base, t4_base + 4096 * 256 + 4096, cycle + 8);
    wait_int(16, 50000);
    if (emb_watch_violations() != 0)
      fail($sformatf("ring 0 reported idle with %0d reads of its jobs outstanding", emb_watch_violations()));
    emb_watch(0, 0, -1);
    wr('h018, 1 << 16);
    wr(ring_reg(0, 'h28), 4);
    js_basic(0, 2, 2, 4);
    submit_only(0, k);
    doorbell(0);
    wait_done(300000);
    if (emb_rec_field(0, k, "status") != 0) fail("job after resume did not complete OK");
  endtask

  // RINGS: TWO STREAMS
  // Rings 0 and 1 stream at once. The stream is parsed as a consumer would, from TID, the tag in
  // TUSER and the sequence numbers in the records, with each ring's jobs taken in command order.
  task automatic rings_two_stream_part(input int jobs);
    int first, k, tag, remaining[2], current[2];
    int pending_k[2][$];
    first = emb_stream_bags();
    for (int i = 0; i < jobs; i++) begin
      js_basic(0, 1 + emb_rand(3), 1, 8);
      emb_js_set("pool", emb_rand(4));
      emb_js_set("wflag", 1);
      emb_js_set("empty_pct", 10);
      submit_only(0, k);
      pending_k[0].push_back(k);
      js_basic(1, 1 + emb_rand(3), 1, 8);
      emb_js_set("ofmt", emb_rand(3));
      submit_only(1, k);
      pending_k[1].push_back(k);
      if (emb_rand(4) == 0) begin
        doorbell(0);
        doorbell(1);
      end
    end
    doorbell(0);
    doorbell(1);
    wait_done(200000);

    remaining = '{0, 0};
    current = '{-1, -1};
    for (int seq = first; seq < emb_stream_bags(); seq++) begin
      int tid = emb_stream_tid(seq), tuser = emb_stream_tuser(seq);
      if (tid > 1) begin
        fail($sformatf("stream bag %0d carries TID %0d, only rings 0 and 1 run", seq, tid));
        break;
      end
      if (remaining[1 - tid] != 0) begin
        fail($sformatf("stream bag %0d of ring %0d falls inside a job of ring %0d", seq, tid, 1 - tid));
        break;
      end
      if (remaining[tid] == 0) begin
        if (pending_k[tid].size() == 0) begin
          fail($sformatf("stream bag %0d of ring %0d after its last job", seq, tid));
          break;
        end
        current[tid] = pending_k[tid].pop_front();
        remaining[tid] = int'(emb_job_field(tid, current[tid], "nbags"));
        if (emb_rec_field(tid, current[tid], "seq") != seq)
          fail($sformatf("ring %0d cmd %0d: record gives sequence %0d, its first bag is %0d", tid,
                         current[tid], emb_rec_field(tid, current[tid], "seq"), seq));
      end
      tag = int'(emb_rec_field(tid, current[tid], "tag"));
      if ((tuser & 15) != tag)
        fail($sformatf("stream bag %0d of ring %0d cmd %0d carries tag %0d, record tag %0d", seq, tid,
                       current[tid], tuser & 15, tag));
      remaining[tid]--;
    end
    for (int r = 0; r < 2; r++)
      if (remaining[r] != 0 || pending_k[r].size() != 0)
        fail($sformatf("ring %0d: %0d jobs and %0d bags of the stream missing", r, pending_k[r].size(),
                       remaining[r]));
  endtask

  task automatic test_rings_two_stream();
    set_fast();
    cfg_lat_max = 300;
    cfg_r_stall = 20;
    cfg_tready = 50;
    table_cfg(0, FMT_FP16, 64, 2000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 32, 2000, 0, 0, 0, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
    rings_two_stream_part(24);
  endtask

  // RINGS: TAG RELEASE
  // The first job of ring 0 writes its bags to memory whose write responses are held, so its
  // record blocks the ring's completion queue. The jobs behind it finish and free their tags, ring 1
  // keeps running on those tags, and ring 0 stops when its 16-entry queue is full.
  task automatic test_rings_tag_release();
    int k, value, jobs_b = 40;
    longint out, start;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 2000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 32, 2000, 0, 0, 0, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
    js_basic(0, 2, 4, 4);
    emb_js_set("mem", 1);
    submit_only(0, k);
    out = emb_job_field(0, k, "out");
    emb_mem_wlat_rule(out, out + 2 * 4096, 12000, 12500);
    doorbell(0);
    for (int i = 0; i < 24; i++) begin
      js_basic(0, 1, 1, 4);
      submit_only(0, k);
    end
    doorbell(0);
    start = cycle;
    for (int i = 0; i < jobs_b; i++) begin
      js_basic(1, 1 + emb_rand(2), 1, 4);
      submit(1);
    end
    do begin
      repeat (50) @(posedge clk);
      rd(ring_reg(1, 'h1C), value);
    end while ((value & 'hFFFF) < jobs_b && cycle - start < 10000);
    if ((value & 'hFFFF) != jobs_b)
      fail($sformatf("ring 1 completed %0d of %0d jobs while ring 0 held its first job", value & 'hFFFF, jobs_b));
    $display("METRIC tag_release_ring1_cycles %0d none", cycle - start);
    rd(ring_reg(0, 'h1C), value);
    if ((value & 'hFFFF) != 0) fail($sformatf("ring 0 CPL_PI %0d with its first job in flight", value & 'hFFFF));
    rd(ring_reg(0, 'h18), value);
    if ((value & 'hFFFF) != 16)
      fail($sformatf("ring 0 dispatched %0d jobs with its first record held, 16 expected", value & 'hFFFF));
    rd('h008, value);
    if (value[2]) fail("STATUS.idle set with ring 0's records waiting");
    wait_done(100000);
    emb_mem_lat_clear();
  endtask

  // RINGS: CI WRITE
  // CI is written while the ring's active enable is clear and the ring is idle. The write sets
  // CPL_PI too, and the jobs that follow take command and record slots from the written index.
  task automatic ci_restart(input int r, input int index, input int jobs);
    int value, last = (index + jobs) & 'hFFFF;
    wr(ring_reg(r, 'h18), index);
    rd(ring_reg(r, 'h18), value);
    if ((value & 'hFFFF) != index)
      fail($sformatf("ring %0d CI reads 0x%04h after writing 0x%04h", r, value, index));
    rd(ring_reg(r, 'h1C), value);
    if ((value & 'hFFFF) != index)
      fail($sformatf("ring %0d CPL_PI reads 0x%04h after CI was written with 0x%04h", r, value, index));
    // PI follows, or the enabled ring would fetch the stale slots from the new CI up to the old PI
    wr(ring_reg(r, 'h14), index);

    wr(ring_reg(r, 'h20), 1 | (2 << 8));
    commit();
    wr_refused(ring_reg(r, 'h18), 0);
    for (int i = 0; i < jobs; i++) begin
      js_basic(0, 1 + emb_rand(3), 1, 6);
      if (i % 3 == 2) emb_js_set("mem", 1);
      submit(r);
    end
    wait_done(100000);

    rd(ring_reg(r, 'h18), value);
    if ((value & 'hFFFF) != last)
      fail($sformatf("ring %0d CI reads 0x%04h, expected 0x%04h", r, value, last));
    // the model takes a record when it is written, and CPL_PI moves on with its write response
    for (int i = 0; i < 50; i++) begin
      rd(ring_reg(r, 'h1C), value);
      if ((value & 'hFFFF) == last) break;
      repeat (20) @(posedge clk);
    end
    if ((value & 'hFFFF) != last)
      fail($sformatf("ring %0d CPL_PI reads 0x%04h, expected 0x%04h", r, value, last));
    wr(ring_reg(r, 'h20), 0);
    commit();
  endtask

  task automatic test_rings_ci_write();
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    for (int r = 0; r < 2; r++) begin
      emb_ring_prepare(r, 3);
      for (int w = 0; w < 5; w++) wr(ring_reg(r, 4 * w), emb_ring_word(r, w));
    end
    commit();

    // across the 16-bit wrap and around the ring, then from an index in the middle
    ci_restart(0, 'hFFFA, 13);
    ci_restart(0, 'h1235, 6);
    ci_restart(1, 'h8003, 9);
  endtask

  // RINGS: RESET STATE
  // Ring 0 runs from its reset registers, so its commands and records share two slots at address 0.
  // A base, size or CI write would drop the ring's fetch state, so none is made to ring 0. The other
  // rings get bases of their own, so that no record of theirs could land at address 0, and stay
  // disabled. Each job completes before the next command is written over the records.
  task automatic test_rings_reset_state();
    int value;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int offset = 0; offset <= 'h2C; offset += 4) begin
        if (offset == 'h28) continue;
        rd(ring_reg(r, offset), value);
        if (value != 0) fail($sformatf("ring %0d register 0x%02h reads 0x%08h after reset", r, offset, value));
      end
    end

    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    for (int r = 1; r < NUM_RINGS; r++) begin
      emb_ring_prepare(r, 2);
      for (int w = 0; w < 5; w++) wr(ring_reg(r, 4 * w), emb_ring_word(r, w));
    end
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    for (int r = 0; r < NUM_RINGS; r++) begin
      rd(ring_reg(r, 'h24), value);
      if (value[0] != (r == 0))
        fail($sformatf("ring %0d active CTRL reads 0x%08h after a commit that enabled ring 0 alone", r, value));
      rd(ring_reg(r, 'h20), value);
      if (r != 0 && value != 0)
        fail($sformatf("ring %0d shadow CTRL reads 0x%08h, never written", r, value));
    end

    for (int i = 0; i < 5; i++) begin
      js_basic(0, 1 + emb_rand(3), 1, 6);
      if (i == 3) emb_js_set("mem", 1);
      submit(0);
      wait_done(50000);
    end
    rd(ring_reg(0, 'h18), value);
    if (value != 5) fail($sformatf("ring 0 CI reads %0d after five jobs", value));
    for (int i = 0; i < 50; i++) begin
      rd(ring_reg(0, 'h1C), value);
      if (value == 5) break;
      repeat (20) @(posedge clk);
    end
    if (value != 5) fail($sformatf("ring 0 CPL_PI reads %0d after five jobs", value));
  endtask

  // COMMIT
  task automatic commit_version(input int t, input int fmt, input int dim, input int rows,
                                input int slow);
    longint base;
    base = emb_tbl_prepare(t, fmt, dim, rows, 0, 0, 0, 0, 0);
    if (slow) emb_mem_lat_rule(base, base + longint'(rows) * 256 + 4096, 2500, 3000);
    table_write(t);
  endtask

  bit storm_run;
  int storm_commits;
  longint storm_worst;

  // One commit, applied within limit cycles of its write: EPOCH moves and commit_pending clears
  task automatic commit_within(input longint limit, input string label);
    int status, epoch_before, epoch_now;
    longint start;
    rd('h010, epoch_before);
    wr('h00C, 1);
    start = cycle;
    do begin
      rd('h008, status);
      rd('h010, epoch_now);
      if (cycle - start > 200000) break;
    end while (status[1] || epoch_now == epoch_before);
    if (cycle - start > storm_worst) storm_worst = cycle - start;
    if (epoch_now != epoch_before + 1 || status[1])
      fail($sformatf("%s: EPOCH %0d to %0d, commit_pending %0d", label, epoch_before, epoch_now, status[1]));
    else if (cycle - start > limit)
      fail($sformatf("%s took %0d cycles to apply, limit %0d", label, cycle - start, limit));
  endtask

  task automatic storm(input int t, input int count);
    for (int i = 0; i < count; i++) begin
      repeat (2000) @(posedge clk);
      commit_version(t, i % 2 ? FMT_BF16 : FMT_FP16, i % 3 ? 64 : 32, 512, 0);
      commit_within(2000, $sformatf("commit %0d of table %0d", i, t));
      storm_commits++;
    end
    storm_run = 1'b0;
  endtask

  // A commit pends while three older versions of table 0 have jobs in flight. Their bags are
  // written to memory whose write responses are held, so the jobs stay in flight after expansion.
  task automatic commit_pending_part();
    int status, epoch0, epoch1, value, k, slot_new;
    int slots[4];
    longint start, out;
    commit_version(0, FMT_FP16, 64, 512, 0);
    table_cfg(1, FMT_FP32, 32, 512, 0, 0, 0, 0);
    for (int r = 0; r < 4; r++) ring_cfg(r, 5, 1);
    commit();
    for (int v = 0; v < 4; v++) begin
      js_basic(0, 2, 4, 4);
      emb_js_set("mem", 1);
      submit_only(v, k);
      out = emb_job_field(v, k, "out");
      if (v < 3) emb_mem_wlat_rule(out, out + 2 * 4096, 9000, 9500);
      doorbell(v);
      wait_ci(v, 1);
      if (v < 3) begin
        commit_version(0, FMT_FP16, 64, 512, 0);
        commit();
      end
    end
    repeat (300) @(posedge clk);
    rd('h010, epoch0);
    rd('h008, status);
    if (status[1]) fail("commit_pending set before the fourth commit");
    commit_version(0, FMT_BF16, 64, 512, 0);
    wr('h00C, 1);
    start = cycle;
    rd('h008, status);
    rd('h010, epoch1);
    if (!status[1])
      fail($sformatf("COMMIT of a table with no free version slot did not pend (%0d jobs pending)",
                     emb_jobs_pending()));
    if (epoch1 != epoch0) fail("EPOCH moved while the commit should pend");

    // refused writes while pending
    rd(table_reg(1, 2), value);
    wr_refused(table_reg(1, 2), value + 7);
    wr_refused(table_reg(0, 0), 0);
    rd(table_reg(1, 2), status);
    if (status != value) fail("a refused shadow write changed the shadow");
    wr_refused('h00C, 1);
    wr_refused('h080, 'h0F);
    wr_refused(ring_reg(1, 'h20), 1 | (5 << 8));
    rd(ring_reg(1, 'h20), value);
    if (value != (1 | (1 << 8))) fail($sformatf("ring 1 shadow CTRL reads 0x%0h after a refused write", value));

    // still pending while the old jobs wait for their write responses
    repeat (3000) @(posedge clk);
    rd('h008, status);
    rd('h010, epoch1);
    if (!status[1] || epoch1 != epoch0)
      fail($sformatf("commit applied %0d cycles after its write with every older version busy",
                     cycle - start));

    // applies once a slot frees
    do begin
      rd('h008, status);
      rd('h010, epoch1);
      if (cycle - start > 30000) begin
        fail("pending commit never applied");
        break;
      end
    end while (status[1] || epoch1 == epoch0);
    if (epoch1 != epoch0 + 1) fail($sformatf("EPOCH %0d after the pending commit, %0d expected", epoch1, epoch0 + 1));
    $display("METRIC commit_pending_cycles %0d none", cycle - start);
    rd(table_reg(0, 6) + 'h1000, value);
    slot_new = value & 3;
    if (!value[8]) fail("table 0 invalid after the pending commit applied");
    rd(table_reg(0, 3) + 'h1000, value);
    if (value != 64) fail($sformatf("active DIM of table 0 reads %0d", value));
    js_basic(0, 2, 4, 4);
    submit(0);
    wait_done(100000);
    for (int v = 0; v < 4; v++) slots[v] = int'(emb_rec_field(v, 0, "slot"));
    if (slot_new == slots[3] || !(slot_new == slots[0] || slot_new == slots[1] || slot_new == slots[2]))
      fail($sformatf("new version took slot %0d, old jobs had slots %0d %0d %0d and current %0d", slot_new,
                     slots[0], slots[1], slots[2], slots[3]));
    emb_mem_lat_clear();
  endtask

  // A commit every 2,000 cycles to table 5 while tables 2 to 4 stream
  task automatic commit_storm_part(input bit setup_rings);
    table_cfg(2, FMT_FP16, 128, 2000, 0, 0, 0, 0);
    table_cfg(3, FMT_BF16, 64, 2000, 0, 0, 0, 0);
    table_cfg(4, FMT_INT8, 64, 2000, 0, 0, 0, 0);
    commit_version(5, FMT_FP16, 64, 512, 0);
    if (setup_rings) for (int r = 0; r < 4; r++) ring_cfg(r, 5, 1);
    commit();
    storm_run = 1'b1;
    storm_commits = 0;
    fork
      storm(5, 8);
    join_none
    while (storm_run) begin
      int pending;
      for (int r = 1; r < 4; r++) begin
        ring_pending(r, pending);
        if (pending < 4) begin
          js_basic(r == 3 ? 5 : r + 1, 3, 4, 12);
          emb_js_set("pool", emb_rand(4));
          emb_js_set("wflag", 1);
          emb_js_set("mem", emb_rand(5) == 0);
          submit(r);
        end
      end
      repeat (100) @(posedge clk);
    end
    wait_done(200000);
  endtask

  // Abort with reads outstanding, then commits until the version slot of the aborted jobs is reused.
  // With hot_rows set every job reads only rows below it, so each version uses the same lines.
  task automatic commit_abort_js(input int hot_rows);
    if (hot_rows != 0) emb_js_set("idx_hi", hot_rows);
  endtask

  task automatic commit_abort_part(input bit setup_rings, input int hot_rows = 0);
    longint base;
    int value, slot_old, ci;
    base = emb_tbl_prepare(6, FMT_FP16, 64, 512, 0, 0, 0, 0, 0);
    emb_mem_lat_rule(base, base + 512 * 128 + 4096, 1500, 2000);
    table_write(6);
    if (setup_rings) begin
      ring_cfg(0, 5, 1);
      ring_cfg(1, 5, 1);
    end
    commit();
    rd(table_reg(6, 6) + 'h1000, value);
    slot_old = value & 3;
    for (int i = 0; i < 4; i++) begin
      js_basic(6, 4, 6, 8);
      commit_abort_js(hot_rows);
      submit(0);
    end
    repeat (700) @(posedge clk);

    // Versions 1 to 3 hold the other slots: 1 and 2 keep jobs in flight on slow rows and 3 is
    // current, so the fourth commit can only take the slot of the aborted jobs, once their reads
    // have returned. Every version is a new region, so a bag that mixed versions would not match
    // its descriptors.
    for (int v = 1; v <= 4; v++) begin
      commit_version(6, v % 2 ? FMT_BF16 : FMT_FP16, 64, 512, v < 3);
      commit();
      if (v == 1) begin
        emb_ring_abort_ok(0, 1);
        wr(ring_reg(0, 'h28), 2);
        emb_watch(base, base + 512 * 128 + 4096, cycle + 8);
      end
      if (v == 4) begin
        rd(table_reg(6, 6) + 'h1000, value);
        if ((value & 3) != slot_old)
          fail($sformatf("fourth commit took slot %0d, only slot %0d of the aborted jobs could free", value & 3,
                         slot_old));
        else if (emb_watch_violations() != 0)
          fail($sformatf("slot %0d reused with %0d reads of the aborted jobs outstanding", slot_old,
                         emb_watch_violations()));
      end

      // the job must be stamped with this version before the next commit
      rd(ring_reg(1, 'h18), ci);
      js_basic(6, 3, 4, 8);
      emb_js_set("repeat_pct", 30);
      commit_abort_js(hot_rows);
      submit(1);
      wait_ci(1, (ci & 'hFFFF) + 1);
    end
    wait_int(16, 50000);
    if (emb_watch_violations() != 0) fail("aborted ring idle with its reads outstanding");
    emb_watch(0, 0, -1);
    wr('h018, 1 << 16);
    wr(ring_reg(0, 'h28), 4);
    wait_done(200000);
    emb_ring_abort_ok(0, 0);
    emb_mem_lat_clear();

    // the reused slot's rows read again, from the cache where it holds them
    if (hot_rows != 0) begin
      for (int i = 0; i < 4; i++) begin
        js_basic(6, 4, 6, 8);
        commit_abort_js(hot_rows);
        submit(i % 2);
      end
      wait_done(100000);
    end
  endtask

  task automatic test_commit();
    set_fast();
    commit_pending_part();
    commit_storm_part(0);
    commit_abort_part(0);
  endtask

  task automatic test_commit_pending_pslverr();
    set_fast();
    commit_pending_part();
  endtask

  task automatic test_commit_abort_reuse();
    set_fast();
    commit_abort_part(1);
  endtask

  // A long forward job on table 0 while table 1 is committed every 2,000 cycles
  task automatic test_commit_long_job();
    int value, epoch0, commits = 8;
    int nbags = EMB_BUILD_SMALL ? 110 : 700;
    set_fast();
    cfg_tready = 100;
    table_cfg(0, FMT_FP16, 128, 1 << 20, 0, 0, 0, 0);
    commit_version(1, FMT_FP16, 64, 512, 0);
    ring_cfg(0, 4, 1);
    ring_cfg(1, 4, 1);
    commit();
    rd('h010, epoch0);
    js_basic(0, nbags, 32, 32);
    submit(0);
    wait_ci(0, 1);
    storm_run = 1'b1;
    storm(1, commits);
    rd(ring_reg(0, 'h1C), value);
    if ((value & 'hFFFF) != 0) fail("the long job completed before the last commit, the case was not reached");
    rd('h014, value);
    if (value != epoch0) fail($sformatf("OLDEST_EPOCH %0d with the job of epoch %0d in flight", value, epoch0));
    rd('h010, value);
    if (value != epoch0 + commits) fail($sformatf("EPOCH %0d after %0d commits from %0d", value, commits, epoch0));
    $display("METRIC commit_long_job_worst_apply %0d 2000", storm_worst);
    js_basic(1, 3, 2, 6);
    submit(1);
    wait_done(400000);
    if (emb_rec_field(0, 0, "epoch") != epoch0) fail("the long job's record has another epoch");
  endtask

  // Throughput of table 0 with and without a commit of table 1 every 2,000 cycles
  task automatic test_commit_swap();
    test_throughput_body(1, 0);
  endtask

  // RESET
  task automatic test_reset();
    int k, status, after;
    longint done;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 2000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 128, 2000, 0, 0, 0, 0);
    ring_cfg(0, 5, 1);
    ring_cfg(1, 5, 1);
    commit();
    for (int i = 0; i < 10; i++) begin
      js_basic(i % 2, 4, 4, 12);
      emb_js_set("mem", i % 3 == 0);
      submit(i % 2);
    end
    errlog_poll = 1'b0;
    repeat (1500) @(posedge clk);

    // reset in mid-traffic, memory and sink reset with the engine
    drain_errlog();
    rst_n <= 1'b0;
    @(posedge clk);
    emb_model_reset();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;

    // prepare commands while the sweep runs, then ring the doorbell during it
    emb_ring_prepare(0, 4);
    emb_ring_adopt(0);
    void'(emb_tbl_prepare(0, FMT_BF16, 32, 3000, 0, 0, 0, 0, 0));
    for (int i = 0; i < 3; i++) begin
      js_basic(0, 3, 2, 6);
      submit_only(0, k);
    end
    repeat (300) @(posedge clk);
    wr(ring_reg(0, 'h14), emb_ring_pi(0));
    done = cycle - release_cycle;
    rd('h008, status);
    $display("METRIC reset_first_access_cycle %0d 1024", done);
    if (done < 1024 || done > 1032)
      fail($sformatf("APB access started in the sweep completed %0d cycles after reset release", done));
    if (!status[0]) fail("STATUS.init_done clear after the sweep");
    rd(ring_reg(0, 'h14), after);
    if ((after & 'hFFFF) != 3) fail($sformatf("PI reads %0d after the doorbell in the first cycle", after));
    rd('h010, after);
    if (after != 0) fail("EPOCH not zero after reset");
    for (int w = 0; w < 5; w++) wr(ring_reg(0, 4 * w), emb_ring_word(0, w));
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    table_write(0);
    commit();
    wait_done(100000);
    errlog_poll = 1'b1;
  endtask

  // THROUGHPUT
  bit tp_running;
  bit side_run;
  int tp_rows = 32;  // rows per bag of the fed jobs
  int tp_idx_hi = 0;  // indices drawn below this row, 0 for the whole table
  bit tp_mem = 1'b0;
  int tp_ostride = 4096;

  task automatic tp_feed(input int rings, input int tbl, input int bags, input int wsum,
                         input int idx64);
    while (tp_running) begin
      int pending;
      for (int r = 0; r < rings; r++) begin
        ring_pending(r, pending);
        if (pending < 6) begin
          js_basic(tbl, bags, tp_rows, tp_rows);
          emb_js_set("pool", wsum ? 1 : 0);
          emb_js_set("wflag", wsum);
          emb_js_set("idx64", idx64);
          if (tp_idx_hi > 0) emb_js_set("idx_hi", tp_idx_hi);
          if (tp_mem) begin
            emb_js_set("mem", 1);
            emb_js_set("ostride", tp_ostride);
          end
          submit(r);
        end
      end
      repeat (64) @(posedge clk);
    end
  endtask

  // Row-data beats over the window as a share of the bandwidth left by R stalls, all rows and the
  // rows in the counted range
  task automatic tp_measure(input int window, output real figure, output real counted);
    longint beats0 = 0, beats1 = 0, range0, start;
    real available;
    for (int p = 0; p < NUM_PORTS; p++) beats0 += row_beats[p];
    range0 = emb_count_beats();
    start = cycle;
    repeat (window) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) beats1 += row_beats[p];
    available = real'(NUM_PORTS) * real'(cycle - start) * (1.0 - real'(cfg_r_stall) / 100.0);
    figure = real'(beats1 - beats0) / available;
    counted = real'(emb_count_beats() - range0) / available;
  endtask

  // Bags completed per cycle over at least the window, counted in whole jobs of the feed from
  // one completion record to another
  task automatic tp_bag_rate(input int window, input int bags, output real rate);
    int done0, done1;
    longint start;
    done0 = emb_jobs_done();
    while (emb_jobs_done() == done0) @(posedge clk);
    done0 = emb_jobs_done();
    start = cycle;
    repeat (window) @(posedge clk);
    done1 = emb_jobs_done();
    while (emb_jobs_done() == done1) @(posedge clk);
    done1 = emb_jobs_done();
    rate = real'(done1 - done0) * real'(bags) / real'(cycle - start);
  endtask

  task automatic test_throughput();
    test_throughput_body(plusarg_int("tp_swap", 0), 1);
  endtask

  task automatic test_throughput_body(input int swap, input bit absolute);
    int dim = plusarg_int("tp_dim", 128);
    int stall = plusarg_int("tp_stall", 20);
    int window = plusarg_int("tp_window", 20000);
    int warm = plusarg_int("tp_warm", 4000);
    int wsum = plusarg_int("tp_wsum", 0);
    int idx64 = plusarg_int("tp_idx64", 0);
    int bags = plusarg_int("tp_bags", 16);
    int pairs = plusarg_int("tp_pairs", 1);
    int fmt = plusarg_int("tp_fmt", FMT_FP16);
    int rings = 2;
    real steady, swapped, steady0, swapped0, steady_sum, swapped_sum, bag_rate;
    longint base0;
    string name;
    tp_rows = plusarg_int("tp_rows", 32);
    tp_idx_hi = plusarg_int("tp_idx_hi", 0);
    tp_mem = plusarg_int("tp_mem", 0) != 0;
    tp_ostride = plusarg_int("tp_ostride", 4096);
    cfg_lat_min = plusarg_int("tp_lat_min", 150);
    cfg_lat_max = plusarg_int("tp_lat_max", 400);
    cfg_r_stall = stall;
    cfg_ar_bp = 0;
    cfg_aw_bp = 0;
    cfg_w_bp = 0;
    cfg_interleave = 30;
    cfg_tready = 100;
    base0 = emb_tbl_prepare(0, fmt, dim, 4194304, 0, 0, 0, 0, 0);
    table_write(0);
    emb_count_range(base0, base0 + longint'(4194304) * longint'(emb_tbl_word(0, 4)));
    commit_version(1, FMT_FP16, 64, 4096, 0);
    for (int r = 0; r < rings + 1; r++) ring_cfg(r, 6, 1);
    commit();
    tp_running = 1'b1;
    side_run = swap != 0;
    fork
      tp_feed(rings, 0, bags, wsum, idx64);
      while (side_run) begin
        int pending;
        ring_pending(rings, pending);
        if (pending < 2) begin
          js_basic(1, 2, 4, 8);
          submit(rings);
        end
        repeat (200) @(posedge clk);
      end
    join_none
    repeat (warm) @(posedge clk);
    // names built by parts, because a conditional of two string literals pads the shorter one
    name = $sformatf("fwd_fmt%0d_d%0d_stall%0d", fmt, dim, stall);
    if (fmt == FMT_FP16) name = $sformatf("fwd_fp16_d%0d_stall%0d", dim, stall);
    if (fmt == FMT_FP32) name = $sformatf("fwd_fp32_d%0d_stall%0d", dim, stall);
    if (wsum) name = {name, "_wsum"};
    if (idx64) name = {name, "_int64"};
    if (tp_rows != 32) name = {name, $sformatf("_rows%0d", tp_rows)};
    if (tp_idx_hi > 0) name = {name, $sformatf("_over%0d", tp_idx_hi)};
    if (tp_mem) name = {name, $sformatf("_mem%0d", tp_ostride)};
    if (cfg_lat_min != 150 || cfg_lat_max != 400)
      name = {name, $sformatf("_lat%0d_%0d", cfg_lat_min, cfg_lat_max)};

    // the jobs of the side ring would be counted as bags of the feed
    if (swap) begin
      tp_measure(window, steady, steady0);
    end else begin
      fork
        tp_measure(window, steady, steady0);
        tp_bag_rate(window, bags, bag_rate);
      join
      $display("METRIC %s_bags %0.4f none", name, bag_rate);
    end
    // the requirement sets 0.85 for FP16 rows of dimension 128, other jobs are reported only
    if (fmt == FMT_FP16 && dim == 128 && tp_rows == 32 && tp_idx_hi == 0 && !tp_mem && cfg_lat_min == 150
        && cfg_lat_max == 400 && absolute) begin
      $display("METRIC %s %0.3f 0.85", name, steady);
      if (steady < 0.85) fail_metric(name, $sformatf("%s %0.3f below 0.85", name, steady));
    end else begin
      $display("METRIC %s %0.3f none", name, steady);
    end
    if (swap) begin
      // Steady and swap windows alternate and the ratio is taken over their sums, because one
      // pair of short windows scatters by several percent, which is as wide as the margin.
      steady_sum = steady0;
      swapped_sum = 0.0;
      for (int p = 0; p < pairs; p++) begin
        if (p > 0) begin
          repeat (2000) @(posedge clk);
          tp_measure(window, steady, steady0);
          steady_sum += steady0;
        end

        storm_run = 1'b1;
        fork
          storm(1, window / 2000 + 2);
        join_none
        repeat (1000) @(posedge clk);
        tp_measure(window, swapped, swapped0);
        swapped_sum += swapped0;
        $display("swap pair %0d: table 0 steady %0.3f, under commits %0.3f", p, steady0, swapped0);
        while (storm_run) @(posedge clk);
      end

      // table 1 jobs run in both windows, so the ratio counts the rows of table 0 alone
      $display("METRIC swap_over_steady %0.3f 0.95", swapped_sum / steady_sum);
      $display("METRIC swap_commit_worst_apply %0d 2000", storm_worst);
      if (swapped_sum / steady_sum < 0.95)
        fail_metric("swap_over_steady",
                    $sformatf("table 0 throughput under commits %0.3f of steady", swapped_sum / steady_sum));
      side_run = 1'b0;
    end
    tp_running = 1'b0;
    wait_done(400000);
  endtask

  // EXPANDER
  // Tables for the expander tests: short FP16 rows, long FP32 rows, INT8 rows and a fault-policy
  // FP16 table, each with enough rows for INT64 indices above 2^31 to be out of range.
  task automatic fwd_tables();
    table_cfg(0, FMT_FP16, 64, 5000, 0, 0, 0, 0);
    table_cfg(1, FMT_FP32, 128, 3000, 0, 0, 0, 0);
    table_cfg(2, FMT_INT8, 40, 3000, 0, 0, 0, 1);
    table_cfg(3, FMT_FP16, 16, 3000, 0, 0, 1, 0);
    table_cfg(4, FMT_BF16, 300, 2000, 0, 0, 0, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
  endtask

  // One-row bags on every format and pooling mode, many bags per job
  task automatic test_fwd_one_row();
    set_fast();
    cfg_tready = 100;
    fwd_tables();
    for (int i = 0; i < 12; i++) begin
      int t = i % 5 == 3 ? 0 : i % 5;
      js_basic(t, 24 + emb_rand(40), 1, 1);
      emb_js_set("pool", i % 4);
      emb_js_set("wflag", i % 4 == 1 || emb_rand(2));
      emb_js_set("ofmt", emb_rand(3));
      emb_js_set("idx64", i % 3 == 0);
      emb_js_set("empty_pct", i % 4 == 2 ? 10 : 0);
      submit(i % 2);
    end
    wait_done(200000);
  endtask

  // Memory-output bags that cross a 4 KB page
  // Strides of 576 and 1280 bytes put bag 7 of table 1 and bag 3 of table 4 across the first page
  // boundary, so each of those bags is written as two bursts.
  task automatic test_fwd_page_cross();
    set_fast();
    fwd_tables();
    for (int i = 0; i < 6; i++) begin
      int t = i % 2 == 0 ? 1 : 4;
      js_basic(t, 10 + emb_rand(8), 1, 6);
      emb_js_set("pool", i % 4);
      emb_js_set("wflag", i % 4 == 1);
      emb_js_set("ofmt", i % 3);
      emb_js_set("mem", 1);
      emb_js_set("ostride", t == 1 ? 576 : 1280);
      submit(i % 2);
    end
    wait_done(200000);
  endtask

  // Bags of 1 to 300 rows mixed with empty and one-row bags
  task automatic test_fwd_mixed_len();
    set_fast();
    fwd_tables();
    for (int i = 0; i < 8; i++) begin
      int t = i % 3 == 2 ? 2 : i % 2;
      js_basic(t, 4 + emb_rand(6), 1, 300);
      emb_js_set("pool", emb_rand(4));
      emb_js_set("wflag", 1);
      emb_js_set("empty_pct", 15);
      emb_js_set("repeat_pct", 10);
      emb_js_set("idx64", emb_rand(2));
      emb_js_set("ofmt", emb_rand(3));
      emb_js_set("mem", i == 5);
      submit(i % 2);
      js_basic(0, 6, 1, 1);
      submit(1 - i % 2);
    end
    wait_done(300000);
  endtask

  // Jobs of one bag, back to back on two rings, so job boundaries come every few rows. The
  // stream is parsed by TID, TUSER and the records, as rings_two_stream does.
  task automatic test_fwd_b2b_rings();
    int first, k, tag;
    int pending_k[2][$];
    set_fast();
    cfg_tready = 100;
    cfg_r_stall = 0;
    fwd_tables();
    first = emb_stream_bags();
    for (int i = 0; i < 40; i++) begin
      for (int r = 0; r < 2; r++) begin
        js_basic(r == 0 ? 0 : emb_rand(2), 1, 1, 6);
        emb_js_set("pool", emb_rand(4));
        emb_js_set("wflag", 1);
        submit_only(r, k);
        pending_k[r].push_back(k);
      end
    end
    doorbell(0);
    doorbell(1);
    wait_done(200000);
    for (int seq = first; seq < emb_stream_bags(); seq++) begin
      int tid = emb_stream_tid(seq), current;
      if (tid > 1 || pending_k[tid].size() == 0) begin
        fail($sformatf("stream bag %0d carries TID %0d with no job of that ring left", seq, tid));
        break;
      end
      current = pending_k[tid].pop_front();
      if (emb_rec_field(tid, current, "seq") != seq)
        fail($sformatf("ring %0d cmd %0d: record gives sequence %0d, its bag is %0d", tid, current,
                       emb_rec_field(tid, current, "seq"), seq));
      tag = int'(emb_rec_field(tid, current, "tag"));
      if ((emb_stream_tuser(seq) & 15) != tag)
        fail($sformatf("stream bag %0d carries tag %0d, record tag %0d", seq, emb_stream_tuser(seq) & 15, tag));
    end
    for (int r = 0; r < 2; r++)
      if (pending_k[r].size() != 0) fail($sformatf("ring %0d: %0d jobs without a stream bag", r, pending_k[r].size()));
  endtask

  // Weighted sums with INT64 indices and offsets, with indices that are out of range only in
  // their upper half
  task automatic test_fwd_wsum_int64();
    set_fast();
    fwd_tables();
    for (int i = 0; i < 10; i++) begin
      int t = i % 3 == 1 ? 1 : i % 3 == 2 ? 4 : 0;
      js_basic(t, 6 + emb_rand(10), 1, 40);
      emb_js_set("pool", 1);
      emb_js_set("wflag", 1);
      emb_js_set("wmix", i % 4 == 3);
      emb_js_set("idx64", 1);
      emb_js_set("repeat_pct", 20);
      emb_js_set("ofmt", emb_rand(3));
      if (i % 2) begin
        emb_js_force(3, 64'h1_0000_0005);
        emb_js_force(4, 64'h8000_0000_0000_0002);
      end
      submit(i % 2);
    end
    wait_done(300000);
  endtask

  // Out-of-range indices at even and odd positions, alone and in pairs, under the zero policy
  // (tables 0 and 1) and the fault policy (table 3)
  task automatic test_fwd_oor_pair();
    set_fast();
    fwd_tables();
    // the log holds 64 records, so it is drained after each job
    for (int i = 0; i < 6; i++) begin
      js_basic(i % 2, 6, 1, 16);
      emb_js_set("oor_pct", 10 + 10 * (i % 3));
      emb_js_set("idx64", i >= 3);
      emb_js_set("pool", emb_rand(4));
      emb_js_set("wflag", 1);
      emb_js_force(4, -1);
      emb_js_force(5, 5000 + i);
      submit(i % 2);
      wait_done(100000);
      drain_errlog();
    end
    for (int pos = 0; pos < 8; pos++) begin
      js_basic(3, 4, 3, 3);
      emb_js_set("idx64", pos % 3 == 0);
      emb_js_force(pos + 1, pos % 2 ? 3000 : -7);
      if (pos % 4 == 3) emb_js_force(pos + 2, 3001);
      if (pos % 3 == 0) emb_js_force(pos, 64'h1_0000_0001);
      submit(pos % 2);
    end
    wait_done(200000);
  endtask

  // Aborts of ring 0 while its rows are slow, so both rows of an issue cycle are in flight, with
  // ring 1 running on. Each abort is followed by a resume and a job that must complete OK.
  task automatic test_fwd_abort_pair();
    longint base;
    int k, status;
    set_fast();
    fwd_tables();
    base = emb_tbl_prepare(5, FMT_FP16, 64, 4096, 0, 0, 0, 0, 0);
    table_write(5);
    emb_mem_lat_rule(base, base + 4096 * 128 + 4096, 300, 600);
    commit();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 4; i++) begin
        js_basic(5, 8, 20, 40);
        emb_js_set("pool", emb_rand(4));
        emb_js_set("wflag", 1);
        submit_only(0, k);
        js_basic(0, 3, 2, 8);
        submit_only(1, k);
      end
      doorbell(0);
      doorbell(1);
      repeat (400 + 300 * round + emb_rand(200)) @(posedge clk);
      emb_ring_abort_ok(0, 1);
      wr(ring_reg(0, 'h28), 2);
      emb_watch(base, base + 4096 * 128 + 4096, cycle + 8);
      wait_int(16, 50000);
      if (emb_watch_violations() != 0)
        fail($sformatf("ring 0 reported idle with %0d reads of its jobs outstanding", emb_watch_violations()));
      emb_watch(0, 0, -1);
      wr('h018, 1 << 16);
      wr(ring_reg(0, 'h28), 4);
      wait_done(100000);
      emb_ring_abort_ok(0, 0);
      js_basic(5, 2, 2, 6);
      submit_only(0, k);
      doorbell(0);
      wait_done(100000);
      if (emb_rec_field(0, k, "status") != 0) fail($sformatf("job after resume %0d did not complete OK", round));
    end
  endtask

  // CUT JOBS WITH WRITE ERRORS
  // Memory jobs on rings 0 and 1 alternate, each faulted by a row read error in bag 0 and with the
  // writes of every fourth bag failing. Write responses are slow, so one job's failed bags are still
  // waiting for their responses while the next job's bags are written. Every bag that was output
  // and failed must give one record with its own bag number within the job.
  int  cut_jobs;
  int  cut_ring[12];
  int  cut_cmd[12];
  longint cut_out[12];
  longint cut_first_aw[12];
  longint cut_last_b[12];
  bit  cut_watch_run;

  function automatic int cut_job_of(input longint addr);
    for (int i = 0; i < cut_jobs; i++)
      if (addr >= cut_out[i] && addr < cut_out[i] + 4096 * 48) return i;
    return -1;
  endfunction

  // The failed bags of each job, from their AW to their last B
  task automatic cut_watch();
    longint aw_addr[NUM_PORTS][$], aw_cycle[NUM_PORTS][$];
    while (cut_watch_run) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_axi_bvalid[p] && m_axi_bready[p] && m_axi_bid[p*AXI_ID_W+:AXI_ID_W] == 0 &&
            aw_addr[p].size() != 0) begin
          int job = cut_job_of(aw_addr[p][0]);
          if (job >= 0 && m_axi_bresp[p*2+:2] >= 2) begin
            if (cut_first_aw[job] < 0 || aw_cycle[p][0] < cut_first_aw[job])
              cut_first_aw[job] = aw_cycle[p][0];
            if (cycle > cut_last_b[job]) cut_last_b[job] = cycle;
          end
          void'(aw_addr[p].pop_front());
          void'(aw_cycle[p].pop_front());
        end
        if (m_axi_awvalid[p] && m_axi_awready[p] && m_axi_awid[p*AXI_ID_W+:AXI_ID_W] == 0) begin
          aw_addr[p].push_back(longint'(m_axi_awaddr[p*ADDR_W+:ADDR_W]));
          aw_cycle[p].push_back(cycle);
        end
      end
    end
  endtask

  task automatic test_fwd_cut_write_errors();
    int k, overlaps = 0;
    longint bad_row[2];
    set_fast();
    table_cfg(1, FMT_FP32, 64, 2000, 0, 0, 1, 0);
    table_cfg(2, FMT_FP16, 128, 2000, 0, 0, 1, 0);
    ring_cfg(0, 6, 1);
    ring_cfg(1, 6, 1);
    commit();
    for (int r = 0; r < 2; r++) begin
      bad_row[r] = emb_row_addr(1 + r, 1950);
      emb_mem_err_rule(bad_row[r], bad_row[r] + 256, r == 0 ? 2 : 3, 0);
    end

    cut_jobs = 0;
    for (int round = 0; round < 6; round++) begin
      int r = round % 2;
      js_basic(1 + r, 48, 2, 6);
      emb_js_set("mem", 1);
      emb_js_set("wflag", 1);
      emb_js_set("idx_hi", 1900);
      emb_js_set("pool", emb_rand(3));
      emb_js_set("ofmt", emb_rand(3));
      emb_js_force(1, 1950);
      submit_only(r, k);
      cut_ring[cut_jobs] = r;
      cut_cmd[cut_jobs] = k;
      cut_out[cut_jobs] = emb_job_field(r, k, "out");
      cut_first_aw[cut_jobs] = -1;
      cut_last_b[cut_jobs] = -1;
      emb_mem_wlat_rule(cut_out[cut_jobs], cut_out[cut_jobs] + 4096 * 48, 300, 500);

      // at most eight records per job, so the log cannot overflow between drains
      for (int b = 1; b < 32; b += 4)
        emb_mem_err_rule(cut_out[cut_jobs] + 4096 * b, cut_out[cut_jobs] + 4096 * b + 64, 2, 1);
      cut_jobs++;
    end
    cut_watch_run = 1'b1;
    fork
      cut_watch();
    join_none
    doorbell(0);
    doorbell(1);
    wait_done(200000);
    cut_watch_run = 1'b0;

    // every job cut, and failed bags of jobs of both rings in flight together
    for (int i = 0; i < cut_jobs; i++) begin
      longint status = emb_rec_field(cut_ring[i], cut_cmd[i], "status");
      longint bags = emb_rec_field(cut_ring[i], cut_cmd[i], "bags");
      $display("ring %0d cmd %0d: status %0d, %0d bags, failed writes from cycle %0d to %0d",
               cut_ring[i], cut_cmd[i], status, bags, cut_first_aw[i], cut_last_b[i]);
      if (status != 2 || bags >= 48)
        fail($sformatf("ring %0d cmd %0d: status %0d with %0d of 48 bags, the job was not cut by its row fault",
                       cut_ring[i], cut_cmd[i], status, bags));
      if (cut_first_aw[i] < 0)
        fail($sformatf("ring %0d cmd %0d: no bag write failed, the case was not reached", cut_ring[i], cut_cmd[i]));
    end
    for (int i = 0; i < cut_jobs; i++)
      for (int j = i + 1; j < cut_jobs; j++)
        if (cut_ring[i] != cut_ring[j] && cut_first_aw[i] >= 0 && cut_first_aw[j] >= 0 &&
            cut_first_aw[j] < cut_last_b[i] && cut_first_aw[i] < cut_last_b[j])
          overlaps++;
    $display("METRIC cut_write_error_job_overlaps %0d none", overlaps);
    if (overlaps == 0)
      fail("no two jobs of different rings had failed bag writes in flight together, the case was not reached");
    emb_mem_err_clear();
    emb_mem_lat_clear();
  endtask

  // LATENCY
  // A bag of eight FP16 rows of dimension 64 whose INT32 indices sit in one R beat, on a quiet
  // engine with TREADY high. The rows are read first by warm-up jobs, and the measured run must hit
  // on every row. The index beat is held back in memory so that it is the last control beat to
  // arrive, and the count runs from its R handshake to the TLAST handshake of the bag.
  task automatic latency_job(output int k, output int cycles);
    longint idx;
    js_basic(0, 1, 8, 8);
    for (int i = 0; i < 8; i++) emb_js_force(i, 10 + 3 * i);
    submit_only(0, k);
    idx = emb_job_field(0, k, "idx");
    emb_mem_lat_clear();
    emb_mem_lat_rule(idx, idx + 64, 200, 200);
    r_watch_addr = idx;
    doorbell(0);
    wait_done(20000);
    cycles = int'(tlast_cycle - watch_cycle[0]);
    r_watch_addr = -1;
    emb_mem_lat_clear();
  endtask

  task automatic test_latency();
    int k, cycles = -1, best = -1, value, hit_run = 0;
    bit err;
    longint hits_before[NUM_PORTS], lookups_before[NUM_PORTS];
    cfg_lat_min = 20;
    cfg_lat_max = 40;
    cfg_r_stall = 0;
    cfg_ar_bp = 0;
    cfg_interleave = 0;
    cfg_tready = 100;
    table_cfg(0, FMT_FP16, 64, 1024, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    commit();
    for (int i = 0; i < 4; i++) latency_job(k, cycles);
    for (int attempt = 0; attempt < 4 && !hit_run; attempt++) begin
      int hits = 0, lookups = 0;
      bit counted = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        hits_before[p] = 0;
        lookups_before[p] = 0;
        for (int c = 0; c < 4; c++) begin
          apb.read('h0C0 + 'h10 * p + 4 * c, value, err);
          if (err) counted = 1'b0;
          if (c == 0) hits_before[p] = value;
          lookups_before[p] += value;
        end
      end
      repeat (200) @(posedge clk);
      latency_job(k, cycles);
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint sum = 0;
        for (int c = 0; c < 4; c++) begin
          apb.read('h0C0 + 'h10 * p + 4 * c, value, err);
          if (err) counted = 1'b0;
          if (c == 0) hits += value - int'(hits_before[p]);
          sum += value;
        end
        lookups += int'(sum - lookups_before[p]);
      end
      $display("latency run %0d: %0d cycles, %0d hits of %0d lookups%s", attempt, cycles, hits, lookups,
               counted ? "" : " (cache counters not readable)");
      if (best < 0 || cycles < best) best = cycles;
      if (!counted) break;
      if (hits == 8 && lookups == 8) begin
        hit_run = 1;
        best = cycles;
      end
    end
    $display("METRIC latency_cycles %0d %s", best, EMB_BUILD_SMALL ? "none" : "48");
    if (!hit_run) fail("the measured bag did not hit the cache on all eight rows");
    else if (!EMB_BUILD_SMALL && best > 48)
      fail_metric("latency_cycles", $sformatf("bag latency %0d cycles, the limit is 48", best));
  endtask
