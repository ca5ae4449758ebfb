  // QUANTIZED AND PLAIN ROWS ON ONE SLICE
  // Tables 0 to 3 are quantized and tables 4 to 7 are not, and every round runs short jobs that
  // alternate between one of each on ring 0. Quantized rows of one chunk leave gaps between their
  // chunks, so a plain row that follows waits behind a lone chunk in the conversion pipeline.
  // The rounds sweep bag sizes, memory latency and R stalls over hot rows, which hit in the
  // cache after the first rounds, and over cold rows, which keep the quantized rows slow while
  // the plain rows behind them are ready.
  int deq_mix_rows = 48;

  task automatic deq_mix_tables();
    int fmts[8] = '{FMT_INT8, FMT_INT8, FMT_INT4, FMT_INT4, FMT_FP32, FMT_FP16, FMT_BF16, FMT_FP16};
    for (int t = 0; t < 8; t++) begin
      int dim = 4 + emb_rand(LANES - 3);
      int scale = t % 2;
      if (t == 3 || t == 7) dim = LANES + 1 + emb_rand(LANES);
      table_cfg(t, fmts[t], dim, 4096, 0, scale, 0, 0);
    end
  endtask

  // Bags of len_min to len_max rows from rows lo to hi - 1 of table t
  task automatic deq_mix_job(input int t, input int nbags, input int len_min, input int len_max,
                             input int lo, input int hi, input int oor);
    int k;
    js_basic(t, nbags, len_min, len_max);
    emb_js_set("idx_lo", lo);
    emb_js_set("idx_hi", hi);
    emb_js_set("pool", emb_rand(4));
    emb_js_set("wflag", 1);
    emb_js_set("ofmt", emb_rand(3));
    emb_js_set("oor_pct", oor);
    emb_js_set("empty_pct", emb_rand(4) == 0 ? 10 : 0);
    submit_only(0, k);
  endtask

  task automatic test_deq_slow_fast_mix();
    int rounds = plusarg_int("deq_rounds", 48);
    int lat_min[4] = '{1, 5, 20, 150};
    int lat_max[4] = '{4, 40, 60, 400};
    int stalls[4] = '{0, 0, 10, 30};
    set_fast();
    cfg_tready = 100;
    deq_mix_tables();
    ring_cfg(0, 6, 1);
    commit();

    for (int round = 0; round < rounds; round++) begin
      int slow = emb_rand(4);
      int fast = 4 + emb_rand(4);
      int speed = emb_rand(4);
      int jobs = 4 + 2 * emb_rand(4);
      int qlen = 1 + emb_rand(4);
      int flen = 1 + emb_rand(4);
      bit cold = round >= 4 && emb_rand(3) == 0;
      bit fast_first = emb_rand(2);
      int cold_lo = deq_mix_rows + 64 * round;
      cfg_lat_min = lat_min[speed];
      cfg_lat_max = lat_max[speed];
      cfg_r_stall = stalls[emb_rand(4)];
      for (int j = 0; j < jobs; j++) begin
        bit quantized = (j % 2 == 0) != fast_first;
        int nbags = 1 + emb_rand(3);
        if (quantized) begin
          if (cold) deq_mix_job(slow, nbags, qlen, qlen + 1, cold_lo + 8 * j, cold_lo + 8 * j + 8, 0);
          else deq_mix_job(slow, nbags, qlen, qlen + 1, 0, deq_mix_rows, round % 8 == 7 ? 10 : 0);
        end else begin
          deq_mix_job(fast, nbags, flen, flen + 1, 0, deq_mix_rows, 0);
        end
      end
      doorbell(0);
      wait_done(100000);
      drain_errlog();
    end
  endtask
