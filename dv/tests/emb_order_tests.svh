  // ORDER STEPS
  longint order_base;

  // Table 0 rows are slow, so a job of ring 0 stays in flight for 1,500 cycles after its reads
  task automatic order_setup();
    set_fast();
    order_base = emb_tbl_prepare(0, FMT_FP16, 64, 4096, 0, 0, 0, 0, 0);
    table_write(0);
    table_cfg(1, FMT_FP32, 32, 1000, 0, 0, 0, 0);
    emb_mem_lat_rule(order_base, order_base + 4096 * 128 + 4096, 1500, 1800);
    for (int r = 0; r < 3; r++) ring_cfg(r, 4, 1);
    commit();
    wr('h018, -1);
  endtask

  task automatic slow_job(input int r, input bit barrier, output int k);
    js_basic(0, 2, 4, 4);
    emb_js_set("barrier", barrier);
    submit_only(r, k);
  endtask

  task automatic fast_job(input int r, output int k);
    js_basic(1, 2, 2, 4);
    submit_only(r, k);
  endtask

  // Jobs of ring r from first on, the first one dispatched and its rows requested
  task automatic slow_jobs(input int r, input int count, output int first);
    int k;
    for (int i = 0; i < count; i++) begin
      slow_job(r, 0, k);
      if (i == 0) first = k;
    end
    doorbell(r);
    wait_ci(r, first + 1);
    repeat (300) @(posedge clk);
  endtask

  task automatic ring_cmd(input int r, input int value);
    wr(ring_reg(r, 'h28), value);
  endtask

  task automatic ring_word(input int r, input int offset, output int value);
    rd(ring_reg(r, offset), value);
    if (offset == 'h18 || offset == 'h1C) value &= 'hFFFF;
  endtask

  // 64-bit address from two words of the model's copy of ring r (0 for CMD_BASE, 2 for CPL_BASE)
  function automatic longint ring_base(input int r, input int word);
    return longint'(emb_ring_word(r, word)) & 64'hFFFF_FFFF | (longint'(emb_ring_word(r, word + 1)) << 32);
  endfunction

  // The case needs a job of ring r in flight right after the write that was just made
  task automatic expect_busy(input int r, input string label);
    int value;
    ring_word(r, 'h2C, value);
    if (!value[1]) fail($sformatf("%s: ring %0d has no job in flight, the case was not reached", label, r));
  endtask

  task automatic int_stays_clear(input int bit_index, input int cycles, input string label);
    int status;
    longint start = cycle;
    do begin
      repeat (50) @(posedge clk);
      rd('h018, status);
      if (status[bit_index]) begin
        fail($sformatf("%s: INT_STATUS bit %0d set again", label, bit_index));
        return;
      end
    end while (cycle - start < cycles);
  endtask

  task automatic expect_range(input int r, input int lo, input int hi, input int status,
                              input string label);
    for (int k = lo; k < hi; k++) expect_status(r, k, status, label);
  endtask

  // RING STOPS MEETING JOBS IN FLIGHT
  task automatic test_rings_stop_order();
    int first, k, ka, kb, ci, cpl, cpl_stop, value, status;
    order_setup();

    // drain, then abort while the drained jobs are in flight
    slow_jobs(0, 5, first);
    ring_cmd(0, 1);
    expect_busy(0, "drain then abort");
    rd('h018, status);
    if (status[16]) fail("INT_STATUS bit 16 set after a drain with jobs in flight");
    ring_word(0, 'h18, ci);
    ring_word(0, 'h1C, cpl);
    emb_ring_abort_ok(0, 1);
    ring_cmd(0, 2);
    expect_busy(0, "drain then abort");
    emb_watch(order_base, order_base + 4096 * 128 + 4096, cycle + 8);
    wait_int(16, 50000);
    if (emb_watch_violations() != 0)
      fail($sformatf("drain then abort: ring 0 reported idle with %0d reads outstanding", emb_watch_violations()));
    emb_watch(0, 0, -1);
    ring_word(0, 'h2C, value);
    if (value[1:0] != 2'b01) fail($sformatf("drain then abort: RSTATUS 0x%0h with the stop reported", value));
    wr('h018, 1 << 16);
    ring_still(0, ci, 1500, "drain then abort");
    int_stays_clear(16, 500, "drain then abort");
    wait_records(0);
    expect_range(0, cpl, ci, ST_ABORTED, "job in flight at the abort after a drain");
    ring_cmd(0, 4);
    wait_done(100000);
    expect_range(0, ci, first + 5, ST_OK, "job dispatched after RESUME");
    emb_ring_abort_ok(0, 0);

    // abort, then drain before the aborted job retires, with a rung command held by its barrier
    slow_job(0, 0, ka);
    slow_job(0, 1, kb);
    doorbell(0);
    wait_ci(0, ka + 1);
    repeat (300) @(posedge clk);
    emb_ring_abort_ok(0, 1);
    ring_cmd(0, 2);
    ring_cmd(0, 1);
    expect_busy(0, "abort then drain");
    wait_int(16, 50000);
    wr('h018, 1 << 16);
    int_stays_clear(16, 1500, "abort then drain");
    ring_still(0, ka + 1, 0, "abort after a doorbell");
    ring_word(0, 'h14, value);
    if (value != kb + 1) fail($sformatf("PI reads %0d after an abort, %0d was rung", value, kb + 1));
    wait_records(0);
    expect_status(0, ka, ST_ABORTED, "job in flight at an abort followed by a drain");
    ring_cmd(0, 4);
    wait_done(100000);
    expect_status(0, kb, ST_OK, "command rung before an abort, dispatched after RESUME");
    emb_ring_abort_ok(0, 0);

    // RESUME before the drained jobs retire: dispatch goes on at once and bit 16 stays clear
    for (int op = 1; op <= 2; op++) begin
      longint start;
      slow_jobs(0, 2, first);
      ring_word(0, 'h1C, cpl_stop);
      if (op == 2) emb_ring_abort_ok(0, 1);
      ring_cmd(0, op);
      ring_word(0, 'h18, ci);
      fast_job(0, k);
      doorbell(0);
      repeat (200) @(posedge clk);
      ring_word(0, 'h18, value);
      if (value != ci) fail($sformatf("stopped ring 0 dispatched, CI %0d then %0d", ci, value));
      ring_cmd(0, 4);
      expect_busy(0, "RESUME before retirement");
      start = cycle;
      do begin
        ring_word(0, 'h18, value);
        if (cycle - start > 1000) break;
      end while (value == ci);
      ring_word(0, 'h1C, cpl);
      if (value == ci) fail($sformatf("ring 0 dispatched nothing within 1,000 cycles of RESUME (op %0d)", op));
      else if (cpl >= ci)
        fail($sformatf("the stopped jobs retired before the dispatch after RESUME, the case was not reached (op %0d)", op));
      wait_done(100000);
      repeat (500) @(posedge clk);
      rd('h018, status);
      if (status[16]) fail($sformatf("INT_STATUS bit 16 set for a stop (op %0d) resumed before its jobs retired", op));
      expect_range(0, cpl_stop, ci, op == 2 ? ST_ABORTED : ST_OK, "job in flight at a stop resumed early");
      expect_status(0, k, ST_OK, "job dispatched after an early RESUME");
      emb_ring_abort_ok(0, 0);
    end

    // abort and resume in one write, the next command held by its barrier
    slow_job(0, 0, ka);
    slow_job(0, 1, kb);
    doorbell(0);
    wait_ci(0, ka + 1);
    repeat (300) @(posedge clk);
    emb_ring_abort_ok(0, 1);
    ring_cmd(0, 6);
    ring_word(0, 'h18, ci);
    expect_busy(0, "abort with resume");
    if (ci != ka + 1) fail($sformatf("barrier job dispatched before the aborted job retired (CI %0d)", ci));
    rd(ring_reg(0, 'h2C), value);
    if (value[0]) fail("RSTATUS.stopped set after abort with resume");
    wait_done(100000);
    expect_status(0, ka, ST_ABORTED, "job in flight at abort with resume");
    expect_status(0, kb, ST_OK, "barrier job after abort with resume");
    emb_ring_abort_ok(0, 0);
    repeat (300) @(posedge clk);
    rd('h018, status);
    if (status[16]) fail("INT_STATUS bit 16 set by abort with resume while jobs were in flight");

    // drain and abort in one write
    slow_jobs(0, 2, first);
    ring_word(0, 'h1C, cpl);
    emb_ring_abort_ok(0, 1);
    ring_cmd(0, 3);
    expect_busy(0, "drain with abort");
    ring_word(0, 'h18, ci);
    wait_int(16, 50000);
    wr('h018, 1 << 16);
    int_stays_clear(16, 1000, "drain with abort");
    ring_still(0, ci, 0, "drain with abort");
    expect_range(0, cpl, ci, ST_ABORTED, "job in flight at drain with abort");
    ring_cmd(0, 4);
    wait_done(100000);
    emb_ring_abort_ok(0, 0);
    emb_mem_lat_clear();
  endtask

  // STOPS OF RINGS WITHOUT JOBS
  // An idle enabled ring, a ring stopped by an earlier drain, a ring whose enable is clear and a
  // ring stopped by a command fetch error each report the stop to the next read.
  task automatic stop_now(input int r, input int value, input string label);
    int status;
    ring_cmd(r, value);
    rd('h018, status);
    if (!status[16+r]) fail($sformatf("%s: INT_STATUS 0x%08h without bit %0d on the read after the write", label,
                                      status, 16 + r));
    wr('h018, 1 << (16 + r));
  endtask

  task automatic test_rings_stop_idle();
    int k, status, value;
    longint addr;
    order_setup();
    fast_job(2, k);
    doorbell(2);
    wait_done(20000);

    stop_now(2, 1, "drain of an idle ring");
    stop_now(2, 2, "abort of a drained ring");
    stop_now(2, 1, "drain of a drained ring");
    ring_cmd(2, 4);
    fast_job(2, k);
    doorbell(2);
    wait_done(20000);
    stop_now(2, 2, "abort of an idle ring");
    ring_cmd(2, 4);

    stop_now(3, 1, "drain of a disabled ring");
    stop_now(3, 2, "abort of a disabled ring");
    ring_cmd(3, 4);

    emb_mem_lat_clear();
    fast_job(1, k);
    addr = emb_cmd_addr(1, k);
    emb_mem_err_rule(addr, addr + 64, 2, 0);
    emb_expect_rec(7, 1, k);
    doorbell(1);
    wait_int(9, 20000);
    ring_word(1, 'h2C, value);
    if (value[2:0] != 3'b101) fail($sformatf("RSTATUS 0x%0h after a command fetch error", value));
    stop_now(1, 1, "drain of a ring stopped by a fetch error");
    emb_mem_err_clear();
    wr('h018, 1 << 9);
    ring_cmd(1, 4);
    wait_done(20000);
    expect_status(1, k, ST_OK, "command fetched again after RESUME");
  endtask

  // ABORT WHILE BAG WRITES WAIT FOR THEIR RESPONSES
  // Ring 0's memory-output job has written its bags and waits for write responses held for 3,000
  // cycles. It is drained or aborted, and the stop may be reported only after every response.
  int     order_aw_open;
  longint order_out_lo;
  longint order_out_hi;
  bit     order_watch_run;

  task automatic order_b_watch();
    longint aw_addr[NUM_PORTS][$];
    while (order_watch_run) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_axi_bvalid[p] && m_axi_bready[p] && m_axi_bid[p*AXI_ID_W+:AXI_ID_W] == 0 &&
            aw_addr[p].size() != 0) begin
          if (aw_addr[p][0] >= order_out_lo && aw_addr[p][0] < order_out_hi) order_aw_open--;
          void'(aw_addr[p].pop_front());
        end
        if (m_axi_awvalid[p] && m_axi_awready[p] && m_axi_awid[p*AXI_ID_W+:AXI_ID_W] == 0) begin
          aw_addr[p].push_back(longint'(m_axi_awaddr[p*ADDR_W+:ADDR_W]));
          if (m_axi_awaddr[p*ADDR_W+:ADDR_W] >= order_out_lo && m_axi_awaddr[p*ADDR_W+:ADDR_W] < order_out_hi)
            order_aw_open++;
        end
      end
    end
  endtask

  task automatic test_rings_stop_writes();
    int k, status;
    longint start;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    commit();
    wr('h018, -1);
    order_watch_run = 1'b1;
    fork
      order_b_watch();
    join_none
    for (int abort = 0; abort < 2; abort++) begin
      js_basic(0, 4, 2, 4);
      emb_js_set("mem", 1);
      submit_only(0, k);
      order_out_lo = emb_job_field(0, k, "out");
      order_out_hi = order_out_lo + 4 * 4096;
      order_aw_open = 0;
      emb_mem_wlat_rule(order_out_lo, order_out_hi, 3000, 3000);
      doorbell(0);
      start = cycle;
      while (order_aw_open < 4 && cycle - start < 2000) @(posedge clk);
      if (order_aw_open == 0) fail($sformatf("no bag write of the job was waiting at the %s", abort ? "abort" : "drain"));
      if (abort) emb_ring_abort_ok(0, 1);
      ring_cmd(0, abort ? 2 : 1);
      expect_busy(0, "stop with write responses held");
      do begin
        rd('h018, status);
        if (status[16] && order_aw_open != 0)
          fail($sformatf("ring 0 reported stopped with %0d bag writes of its job awaiting responses", order_aw_open));
      end while (!status[16] && cycle - start < 20000);
      if (!status[16]) fail("ring 0 never reported the stop");
      wait_done(20000);
      expect_status(0, k, abort ? ST_ABORTED : ST_OK, "job with its write responses held");
      emb_ring_abort_ok(0, 0);
      emb_mem_lat_clear();
      wr('h018, 1 << 16);
      ring_cmd(0, 4);
    end
    order_watch_run = 1'b0;
  endtask

  // RING DISABLED UNDER JOBS
  // A commit clears ring 0's enable while its jobs are in flight and more are fetched ahead. The
  // jobs in flight finish, nothing dispatches, CI cannot be written, and a CMD_BASE write made
  // before the jobs retire drops the commands fetched ahead, which are read again from the new
  // address. The fourth command has the barrier flag, so it and those behind it are still waiting
  // when the enable clears. The old slots are overwritten after the CMD_BASE write, so a command
  // taken from them would be unsupported.
  task automatic test_rings_disable_inflight();
    int k, first, ci, cpl, pi, value, status;
    int beats_per_cmd = 64 / (DATA_W / 8);
    longint old_base, new_base;
    order_setup();
    for (int i = 0; i < 10; i++) begin
      slow_job(0, i == 3, k);
      if (i == 0) first = k;
    end
    doorbell(0);
    wait_ci(0, first + 3);
    wr_refused(ring_reg(0, 'h08), emb_ring_word(0, 2));
    wr_refused(ring_reg(0, 'h0C), emb_ring_word(0, 3));
    wr(ring_reg(0, 'h20), 0);
    commit();
    repeat (200) @(posedge clk);
    ring_word(0, 'h18, ci);
    ring_word(0, 'h1C, cpl);
    if (cpl >= ci) fail("no job of ring 0 in flight when its enable cleared, the case was not reached");
    if (ci >= first + 10) fail("every command dispatched before the enable cleared, the case was not reached");
    wr_refused(ring_reg(0, 'h18), ci);

    // new command region holding the same commands
    old_base = ring_base(0, 0);
    new_base = emb_alloc(64 << 4, 4096);
    for (int i = 0; i < 16 * 16; i++) emb_mem_w32(new_base + 4 * i, emb_mem_r32(old_base + 4 * i));
    emb_count_range(new_base, new_base + (64 << 4));
    wr(ring_reg(0, 'h00), int'(new_base));
    wr(ring_reg(0, 'h04), int'(new_base >> 32));
    for (int i = 0; i < 16 * 16; i++) emb_mem_w32(old_base + 4 * i, 32'h0707_0707);
    ring_word(0, 'h1C, value);
    if (value >= ci) fail("ring 0 jobs retired before CMD_BASE was written, the case was not reached");

    // doorbell while disabled, then the jobs in flight run out
    slow_job(0, 0, k);
    doorbell(0);
    wait_records(0);
    ring_word(0, 'h18, value);
    if (value != ci) fail($sformatf("disabled ring 0 dispatched, CI %0d then %0d", ci, value));
    expect_range(0, first, ci, ST_OK, "job in flight when the enable cleared");
    rd('h018, status);
    if (status[16]) fail("INT_STATUS bit 16 set by clearing a ring's enable");
    ring_word(0, 'h14, pi);
    if (pi != k + 1) fail($sformatf("PI reads %0d after a doorbell on a disabled ring, %0d expected", pi, k + 1));

    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    wait_done(100000);
    expect_range(0, ci, k + 1, ST_OK, "job fetched from the new CMD_BASE");
    $display("METRIC disable_refetched_beats %0d %0d", emb_count_beats(), (k + 1 - ci) * beats_per_cmd);
    if (emb_count_beats() < (k + 1 - ci) * beats_per_cmd)
      fail($sformatf("%0d command beats read from the new CMD_BASE, %0d commands were not dispatched",
                     emb_count_beats(), k + 1 - ci));
    emb_count_range(0, 0);
    emb_mem_lat_clear();
  endtask

  // COMMAND BASE MOVED UNDER FETCHES
  // Ring 0's enable clears with three jobs in flight, a barrier command fetched ahead and the fetch
  // of the commands behind it held 3,000 cycles in memory. CMD_BASE then moves to a copy of the
  // ring. The old slots differ from the copy (the barrier command in its cookie, the later ones in
  // every byte), so a command taken from an old fetch completes with a record that the model
  // refuses. The second round rewrites SIZE with its own value after the commands behind the
  // barrier were fetched, and only then restores their cookies in memory. The third writes CI with
  // its own value once the job ahead of the barrier has retired, so the ring is idle with three
  // commands fetched.
  task automatic flip_cookies(input int r, input int lo, input int hi);
    longint addr;
    for (int k = lo; k < hi; k++) begin
      addr = emb_cmd_addr(r, k) + 'h2C;
      emb_mem_w32(addr, ~emb_mem_r32(addr));
    end
  endtask

  task automatic disable_ring0_with_jobs(input int ci_want, input string label);
    int ci, cpl;
    wr(ring_reg(0, 'h20), 0);
    commit();
    ring_word(0, 'h18, ci);
    ring_word(0, 'h1C, cpl);
    if (ci != ci_want) fail($sformatf("%s: CI %0d when the enable cleared, %0d expected", label, ci, ci_want));
    if (cpl >= ci) fail($sformatf("%s: no job of ring 0 in flight at the write, the case was not reached", label));
  endtask

  // The case needs the commands behind the barrier fetched ahead, beats counted from counted on
  task automatic wait_fetched_ahead(input longint counted, input longint beats);
    longint start = cycle;
    while (emb_count_beats() - counted < beats && cycle - start < 2000) @(posedge clk);
    if (emb_count_beats() - counted < beats)
      fail("the commands behind the barrier were not fetched ahead, the case was not reached");
  endtask

  task automatic test_rings_base_refetch();
    int k, first, beats, value;
    int beats_per_cmd = 64 / (DATA_W / 8);
    longint old_base, new_base, slow_lo, slow_hi, counted;
    order_setup();

    // ten commands, the fourth held by its barrier until the first three retire
    for (int i = 0; i < 10; i++) begin
      if (i < 4) slow_job(0, i == 3, k);
      else fast_job(0, k);
      if (i == 0) first = k;
    end
    if (first % 16 != 0) fail($sformatf("ring 0 starts at command %0d, slot 0 expected", first));

    // copy of the ring, then the old slots changed
    old_base = ring_base(0, 0);
    new_base = emb_alloc(64 << 4, 4096);
    for (int i = 0; i < 16 * 16; i++) emb_mem_w32(new_base + 4 * i, emb_mem_r32(old_base + 4 * i));
    flip_cookies(0, first + 3, first + 4);
    slow_lo = emb_cmd_addr(0, first + 4);
    slow_hi = old_base + (64 << 4);
    for (longint a = slow_lo; a < emb_cmd_addr(0, first + 10); a += 4) emb_mem_w32(a, 32'h0707_0707);
    emb_mem_lat_rule(slow_lo, slow_hi, 3000, 3500);
    doorbell(0);
    wait_ci(0, first + 3);
    repeat (100) @(posedge clk);

    disable_ring0_with_jobs(first + 3, "CMD_BASE write");
    emb_count_range(new_base, new_base + (64 << 4));
    counted = emb_count_beats();
    wr(ring_reg(0, 'h00), int'(new_base));
    wr(ring_reg(0, 'h04), int'(new_base >> 32));
    if (emb_reads_before(slow_lo, slow_hi, cycle + 1) == 0)
      fail("no command fetch of ring 0 in flight at the CMD_BASE write, the case was not reached");
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    wait_done(100000);
    expect_range(0, first, first + 10, ST_OK, "ring 0 command around a CMD_BASE write");
    beats = int'(emb_count_beats() - counted);
    $display("METRIC base_refetched_beats %0d %0d", beats, 7 * beats_per_cmd);
    if (beats < 7 * beats_per_cmd)
      fail($sformatf("%0d command beats read from the new CMD_BASE, 7 commands were not dispatched", beats));
    emb_mem_lat_clear();
    emb_mem_lat_rule(order_base, order_base + 4096 * 128 + 4096, 1500, 1800);

    // SIZE written with its own value after the fetch ahead
    for (int i = 0; i < 6; i++) begin
      if (i < 4) slow_job(0, i == 3, k);
      else fast_job(0, k);
      if (i == 0) first = k;
    end
    flip_cookies(0, first + 3, first + 6);
    emb_count_range(emb_cmd_addr(0, first + 3), emb_cmd_addr(0, first + 5) + 64);
    counted = emb_count_beats();
    doorbell(0);
    wait_ci(0, first + 3);
    wait_fetched_ahead(counted, 3 * beats_per_cmd);
    flip_cookies(0, first + 3, first + 6);
    disable_ring0_with_jobs(first + 3, "SIZE write");
    wr(ring_reg(0, 'h10), emb_ring_word(0, 4));
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    wait_done(100000);
    expect_range(0, first, first + 6, ST_OK, "ring 0 command around a SIZE write");
    beats = int'(emb_count_beats() - counted);
    $display("METRIC size_refetched_beats %0d %0d", beats, 6 * beats_per_cmd);
    if (beats < 6 * beats_per_cmd)
      fail($sformatf("%0d beats of the commands behind the barrier read in all, 6 commands' worth expected", beats));

    // CI written with its own value once the job ahead of the fetched commands has retired
    slow_job(0, 0, first);
    for (int i = 0; i < 3; i++) begin
      js_basic(1, 2, 2, 4);
      emb_js_set("barrier", i == 0);
      submit_only(0, k);
    end
    flip_cookies(0, first + 1, first + 4);
    emb_count_range(emb_cmd_addr(0, first + 1), emb_cmd_addr(0, first + 3) + 64);
    counted = emb_count_beats();
    doorbell(0);
    wait_ci(0, first + 1);
    wait_fetched_ahead(counted, 3 * beats_per_cmd);
    disable_ring0_with_jobs(first + 1, "CI write");
    wait_records(0);
    wr(ring_reg(0, 'h18), first + 1);
    ring_word(0, 'h1C, value);
    if (value != first + 1) fail($sformatf("CPL_PI reads %0d after CI was written with %0d", value, first + 1));

    // the slots written again, as the model restarts the ring at CI
    for (int i = 0; i < 3; i++) fast_job(0, k);
    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    doorbell(0);
    wait_done(100000);
    expect_range(0, first, first + 4, ST_OK, "ring 0 command around a CI write");
    beats = int'(emb_count_beats() - counted);
    $display("METRIC ci_refetched_beats %0d %0d", beats, 6 * beats_per_cmd);
    if (beats < 6 * beats_per_cmd)
      fail($sformatf("%0d beats of the commands behind the barrier read in all, 6 commands' worth expected", beats));
    emb_count_range(0, 0);
    emb_mem_lat_clear();
  endtask

  // COMPLETION RING MOVED UNDER JOBS
  // Ring 0's enable clears with four jobs in flight (commands 8 to 11), whose rows are held 1,500
  // cycles. Both halves of CPL_BASE and then SIZE (16 entries to 8) are written before any of the
  // jobs retires, so every record must land at the new base in its slot for the new size, with bit
  // 3 of the command index as its phase bit. Four more commands then run on the moved ring.
  task automatic test_rings_cpl_move();
    int k, first, value;
    longint new_cpl;
    order_setup();
    for (int i = 0; i < 8; i++) fast_job(0, k);
    doorbell(0);
    wait_done(20000);

    for (int i = 0; i < 4; i++) begin
      slow_job(0, 0, k);
      if (i == 0) first = k;
    end
    doorbell(0);
    wait_ci(0, first + 4);
    disable_ring0_with_jobs(first + 4, "CPL_BASE and SIZE writes");
    new_cpl = emb_alloc(32 << 3, 4096) + (longint'(1) << 32);
    wr(ring_reg(0, 'h08), int'(new_cpl));
    wr(ring_reg(0, 'h0C), int'(new_cpl >> 32));
    wr(ring_reg(0, 'h10), 3);
    ring_word(0, 'h1C, value);
    if (value != first) fail($sformatf("ring 0 CPL_PI reads %0d after the writes, the case needs %0d", value, first));
    wait_records(0);
    expect_range(0, first, first + 4, ST_OK, "job in flight when its completion ring moved");

    wr(ring_reg(0, 'h20), 1 | (1 << 8));
    commit();
    for (int i = 0; i < 4; i++) fast_job(0, k);
    doorbell(0);
    wait_done(20000);
    expect_range(0, first + 4, first + 8, ST_OK, "job on the moved completion ring");
    wait_records(0);
    ring_word(0, 'h1C, value);
    if (value != first + 8) fail($sformatf("ring 0 CPL_PI reads %0d, %0d expected", value, first + 8));
    emb_mem_lat_clear();
  endtask

  // INTERRUPT CAUSES TOGETHER
  // A completion with the IRQ flag, an error record, a command fetch error, a drain of an idle ring
  // and a commit are all raised before any is cleared. Each bit is then cleared alone.
  task automatic test_int_causes();
    int k, k0, status, want;
    int causes[5] = '{0, 9, 18, 24, 26};
    longint addr;
    errlog_poll = 1'b0;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    for (int r = 0; r < 3; r++) ring_cfg(r, 4, 1);
    commit();
    drain_errlog();
    wr('h018, -1);
    rd('h018, status);
    if (status != 0) fail($sformatf("INT_STATUS 0x%08h after clearing every bit", status));

    js_basic(0, 2, 4, 4);
    emb_js_set("irq", 1);
    emb_js_force(3, -1);
    submit_only(0, k0);
    js_basic(0, 1, 2, 2);
    submit_only(1, k);
    addr = emb_cmd_addr(1, k);
    emb_mem_err_rule(addr, addr + 64, 2, 0);
    emb_expect_rec(7, 1, k);
    doorbell(0);
    doorbell(1);
    ring_cmd(2, 1);
    wr('h00C, 1);
    wait_int(9, 20000);
    wait_job(0, k0, 20000);
    repeat (100) @(posedge clk);

    want = 0;
    foreach (causes[i]) want |= 1 << causes[i];
    rd('h018, status);
    if (status != want) fail($sformatf("INT_STATUS 0x%08h with every cause raised, 0x%08h expected", status, want));
    if (irq !== 1'b0) fail("irq high with INT_ENABLE zero");
    foreach (causes[i]) begin
      wr('h01C, 1 << causes[i]);
      repeat (2) @(posedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low with only bit %0d enabled and set", causes[i]));
    end
    wr('h01C, ~want);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq high with no set bit enabled");

    // clear one cause at a time, a write of zeros first
    wr('h01C, want);
    wr('h018, 0);
    rd('h018, status);
    if (status != want) fail($sformatf("INT_STATUS 0x%08h after a write of zeros", status));
    foreach (causes[i]) begin
      wr('h018, 1 << causes[i]);
      want &= ~(1 << causes[i]);
      rd('h018, status);
      if (status != want) fail($sformatf("INT_STATUS 0x%08h after clearing bit %0d, 0x%08h expected", status, causes[i], want));
      repeat (2) @(posedge clk);
      if (irq !== (want != 0)) fail($sformatf("irq %b with INT_STATUS 0x%08h enabled", irq, want));
    end
    wr('h01C, 0);

    drain_errlog();
    emb_mem_err_clear();
    ring_cmd(1, 4);
    ring_cmd(2, 4);
    wait_done(20000);
    errlog_poll = 1'b1;
  endtask

  // FETCH ERROR BEHIND FETCHED COMMANDS
  // The third of five commands fails to fetch. The two before it complete, the ring stops with CI
  // at the failed command, and after RESUME the failed command and the one behind it run.
  task automatic test_rings_fetch_order();
    int first, k, value;
    longint addr;
    set_fast();
    table_cfg(1, FMT_FP32, 32, 1000, 0, 0, 0, 0);
    ring_cfg(1, 3, 1);
    commit();
    for (int i = 0; i < 5; i++) begin
      fast_job(1, k);
      if (i == 0) first = k;
    end
    addr = emb_cmd_addr(1, first + 2);
    emb_mem_err_rule(addr, addr + 64, 3, 0);
    emb_expect_rec(7, 1, first + 2);
    doorbell(1);
    wait_int(9, 20000);
    repeat (200) @(posedge clk);
    ring_word(1, 'h2C, value);
    if (value[2:0] != 3'b101) fail($sformatf("RSTATUS 0x%0h after a command fetch error", value));
    ring_word(1, 'h18, value);
    if (value != first + 2) fail($sformatf("CI %0d after the fetch error of command %0d", value, first + 2));
    wait_records(1);
    expect_range(1, first, first + 2, ST_OK, "command fetched before the failed one");
    emb_mem_err_clear();
    wr('h018, 1 << 9);
    ring_cmd(1, 4);
    wait_done(20000);
    expect_range(1, first + 2, first + 5, ST_OK, "command fetched again after RESUME");
  endtask

  // COMPLETION RECORD WRITE ERROR
  // The write of one completion record fails. CPL_PI still passes it, the log gets a code 6 record
  // without the fault bit that names the command, and the ring goes on.
  task automatic test_errlog_cpl_write();
    int k, value, d0, d1, d2, d3, level, seen = 0;
    longint slot;
    errlog_poll = 1'b0;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 3, 1);
    commit();
    js_basic(0, 2, 2, 4);
    submit(0);
    wait_done(20000);
    drain_errlog();
    wr('h018, -1);

    js_basic(0, 2, 2, 4);
    submit_only(0, k);
    slot = ring_base(0, 2) + 32 * (k % 8);
    emb_mem_err_rule(slot, slot + 32, 2, 1);
    doorbell(0);
    wait_done(20000);
    for (int i = 0; i < 50; i++) begin
      ring_word(0, 'h1C, value);
      if (value == k + 1) break;
      repeat (20) @(posedge clk);
    end
    if (value != k + 1) fail($sformatf("CPL_PI reads %0d after a failed record write, %0d expected", value, k + 1));
    emb_mem_err_clear();
    rd('h018, value);
    if (!value[24]) fail($sformatf("INT_STATUS 0x%08h without the error log bit", value));
    rd('h020, level);
    for (int i = 0; i < level; i++) begin
      rd('h028, d0);
      rd('h02C, d1);
      rd('h030, d2);
      rd('h034, d3);
      wr('h038, 1);
      emb_errrec(d0, d1, d2, d3);
      if ((d0 & 'hFF) == 6) seen++;
    end
    if (seen != 1) fail($sformatf("%0d code 6 records after one failed record write", seen));

    js_basic(0, 2, 2, 4);
    submit(0);
    wait_done(20000);
    wr('h018, -1);
    errlog_poll = 1'b1;
  endtask

  // FAILED RECORD WRITES AND THE IRQ FLAG
  // Ring 0 and the build's last ring each write a record without the IRQ flag and then one with it,
  // both failing (SLVERR on ring 0, DECERR on the other). Only the flagged record sets the ring's
  // INT_STATUS bit, and the bit is already set when CPL_PI is seen past the record.
  task automatic test_errlog_cpl_fail_irq();
    int rings_used[2] = '{0, NUM_RINGS - 1};
    int r, k, value, status;
    longint slot, start;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    foreach (rings_used[i]) ring_cfg(rings_used[i], 3, 1);
    commit();
    wr('h018, -1);
    foreach (rings_used[i]) begin
      r = rings_used[i];
      wr('h01C, 1 << r);
      for (int flagged = 0; flagged < 2; flagged++) begin
        js_basic(0, 2, 2, 4);
        emb_js_set("irq", flagged);
        submit_only(r, k);
        slot = ring_base(r, 2) + 32 * (k % 8);
        emb_mem_err_rule(slot, slot + 32, 2 + i, 1);
        doorbell(r);
        start = cycle;
        do begin
          ring_word(r, 'h1C, value);
          if (value != k + 1) repeat (8) @(posedge clk);
        end while (value != k + 1 && cycle - start < 20000);
        rd('h018, status);
        emb_mem_err_clear();
        if (value != k + 1) begin
          fail($sformatf("ring %0d CPL_PI reads %0d after a failed record write, %0d expected", r, value, k + 1));
          break;
        end
        if (status[r] != flagged[0])
          fail($sformatf("ring %0d: INT_STATUS 0x%08h after the failed record of a command %s the IRQ flag", r,
                         status, flagged ? "with" : "without"));
        if (!status[24]) fail($sformatf("ring %0d: INT_STATUS 0x%08h without the error log bit", r, status));
        repeat (2) @(posedge clk);
        if (irq !== flagged[0]) fail($sformatf("ring %0d: irq %b with INT_STATUS 0x%08h and INT_ENABLE bit %0d", r, irq, status, r));
        wait_done(20000);
        wr('h018, -1);
      end
    end
    wr('h01C, 0);

    // both rings go on after their failed records
    foreach (rings_used[i]) begin
      js_basic(0, 2, 2, 4);
      emb_js_set("irq", 1);
      submit(rings_used[i]);
    end
    wait_done(20000);
    // a record counts as written once its line has left the cache, and CPL_PI shows it
    foreach (rings_used[i]) begin
      int dispatched;
      ring_word(rings_used[i], 'h18, dispatched);
      start = cycle;
      do ring_word(rings_used[i], 'h1C, value);
      while (value != dispatched && cycle - start < 2000);
      if (value != dispatched)
        fail($sformatf("ring %0d CPL_PI reads %0d after its last job, %0d expected", rings_used[i], value, dispatched));
    end
    rd('h018, status);
    foreach (rings_used[i])
      if (!status[rings_used[i]]) fail($sformatf("INT_STATUS 0x%08h after a written record of ring %0d with the IRQ flag", status, rings_used[i]));
    wr('h018, -1);
  endtask

  // SHARED COMPLETION RING
  // Rings 0 and 1 write their records to one completion ring of eight slots, so every slot takes
  // records of both rings. Each ring's CPL_PI counts its own records only.
  task automatic test_rings_shared_cpl();
    int k, value, jobs = 12;
    set_fast();
    table_cfg(0, FMT_FP16, 64, 1000, 0, 0, 0, 0);
    ring_cfg(0, 3, 1);
    emb_ring_prepare(1, 3);
    wr(ring_reg(1, 'h00), emb_ring_word(1, 0));
    wr(ring_reg(1, 'h04), emb_ring_word(1, 1));
    wr(ring_reg(1, 'h08), emb_ring_word(0, 2));
    wr(ring_reg(1, 'h0C), emb_ring_word(0, 3));
    wr(ring_reg(1, 'h10), 3);
    wr(ring_reg(1, 'h20), 1 | (1 << 8));
    commit();
    for (int i = 0; i < jobs; i++) begin
      for (int r = 0; r < 2; r++) begin
        js_basic(0, 1 + emb_rand(3), 1, 6);
        emb_js_set("mem", emb_rand(4) == 0);
        submit_only(r, k);
      end
      if (i % 3 == 2) begin
        doorbell(0);
        doorbell(1);
      end
    end
    wait_done(100000);
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 50; i++) begin
        ring_word(r, 'h1C, value);
        if (value == jobs) break;
        repeat (20) @(posedge clk);
      end
      if (value != jobs) fail($sformatf("ring %0d CPL_PI reads %0d with a shared completion ring, %0d expected", r, value, jobs));
    end
  endtask

  // BAG WRITES OF ONE JOB
  // A memory-output job of 48 bags on every slice, with AW backpressure and slow write responses.
  // The first AW of each bag may not come before that of an earlier bag.
  longint order_first_aw[64];
  bit     order_aw_run;
  int     order_aw_ports;

  task automatic order_aw_watch();
    while (order_aw_run) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_axi_awvalid[p] && m_axi_awready[p] && m_axi_awid[p*AXI_ID_W+:AXI_ID_W] == 0 &&
            m_axi_awaddr[p*ADDR_W+:ADDR_W] >= order_out_lo && m_axi_awaddr[p*ADDR_W+:ADDR_W] < order_out_hi) begin
          int b = int'((longint'(m_axi_awaddr[p*ADDR_W+:ADDR_W]) - order_out_lo) / 4096);
          if (order_first_aw[b] < 0) order_first_aw[b] = cycle;
          order_aw_ports |= 1 << p;
        end
      end
    end
  endtask

  task automatic test_fwd_mem_bag_order();
    int k, nbags = 48, late = 0;
    set_fast();
    cfg_aw_bp = 40;
    table_cfg(0, FMT_FP32, 128, 4096, 0, 0, 0, 0);
    ring_cfg(0, 4, 1);
    commit();
    for (int b = 0; b < 64; b++) order_first_aw[b] = -1;
    order_aw_ports = 0;
    js_basic(0, nbags, 1, 12);
    emb_js_set("mem", 1);
    submit_only(0, k);
    order_out_lo = emb_job_field(0, k, "out");
    order_out_hi = order_out_lo + longint'(nbags) * 4096;
    emb_mem_wlat_rule(order_out_lo, order_out_hi, 200, 600);
    order_aw_run = 1'b1;
    fork
      order_aw_watch();
    join_none
    doorbell(0);
    wait_done(100000);
    order_aw_run = 1'b0;
    for (int b = 0; b < nbags; b++) begin
      if (order_first_aw[b] < 0) begin
        fail($sformatf("bag %0d of the memory-output job was never written", b));
        break;
      end
      if (b > 0 && order_first_aw[b] < order_first_aw[b-1]) late++;
    end
    $display("METRIC mem_bags_written_out_of_order %0d 0", late);
    if (NUM_PORTS > 1 && $countones(order_aw_ports) < 2)
      fail($sformatf("the job's bags were written through ports 0x%0h only, the case was not reached", order_aw_ports));
    if (late != 0) fail($sformatf("%0d bags of one job written before an earlier bag", late));
    emb_mem_lat_clear();
  endtask
