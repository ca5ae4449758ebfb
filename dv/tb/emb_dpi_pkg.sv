package emb_dpi_pkg;

  // SETUP
  import "DPI-C" function void emb_model_init(input int small_build, input int seed);
  import "DPI-C" function void emb_model_reset();
  import "DPI-C" function int emb_rand(input int n);
  import "DPI-C" function int emb_tb_rand(input int n);
  import "DPI-C" function void emb_cycle_set(input longint cycle);

  // MEMORY
  import "DPI-C" function longint emb_alloc(input longint bytes, input longint align);
  import "DPI-C" function void emb_region_noise(input longint base, input longint size);
  import "DPI-C" function void emb_mem_w16(input longint addr, input int value);
  import "DPI-C" function void emb_mem_w32(input longint addr, input int value);
  import "DPI-C" function int emb_mem_r32(input longint addr);
  import "DPI-C" function void emb_count_range(input longint lo, input longint hi);
  import "DPI-C" function longint emb_count_beats();
  import "DPI-C" function int emb_mem_rd_beat(input int port, input longint addr,
                                               output bit [511:0] data);
  import "DPI-C" function int emb_mem_wr_beat(input int port, input longint addr,
                                               input bit [511:0] data, input bit [63:0] strb);
  import "DPI-C" function int emb_mem_latency(input int port, input longint addr,
                                               input int lat_min, input int lat_max);
  import "DPI-C" function void emb_mem_err_rule(input longint lo, input longint hi, input int resp,
                                                input int is_write);
  import "DPI-C" function void emb_mem_err_clear();
  import "DPI-C" function void emb_mem_err_once(input longint lo, input longint hi, input int resp,
                                                input int count);
  import "DPI-C" function int emb_mem_err_once_left();
  import "DPI-C" function void emb_mem_lat_rule(input longint lo, input longint hi,
                                                input int lat_min, input int lat_max);
  import "DPI-C" function void emb_mem_lat_clear();
  import "DPI-C" function void emb_mem_wlat_rule(input longint lo, input longint hi,
                                                 input int lat_min, input int lat_max);
  import "DPI-C" function int emb_mem_wr_latency(input int port, input longint addr);
  import "DPI-C" function void emb_mem_ar(input int port, input int id, input longint addr,
                                          input int len, input longint valid_cycle);
  import "DPI-C" function void emb_mem_rdone(input int port, input int id, input longint addr);
  import "DPI-C" function void emb_watch(input longint lo, input longint hi,
                                         input longint from_cycle);
  import "DPI-C" function int emb_watch_violations();
  import "DPI-C" function int emb_reads_before(input longint lo, input longint hi,
                                               input longint cycle_limit);

  // TABLES, RINGS, JOBS
  import "DPI-C" function longint emb_tbl_prepare(input int tbl, input int fmt, input int dim,
                                                  input int rows, input int stride,
                                                  input int scale, input int policy,
                                                  input int cls, input int mix);
  import "DPI-C" function longint emb_tbl_prepare_at(input int tbl, input longint base,
                                                     input int fmt, input int dim,
                                                     input int rows, input int stride,
                                                     input int policy);
  import "DPI-C" function int emb_tbl_word(input int tbl, input int word);
  import "DPI-C" function longint emb_tbl_rows(input int tbl);
  import "DPI-C" function longint emb_row_addr(input int tbl, input longint index);
  import "DPI-C" function void emb_ring_prepare(input int ring, input int size_log2);
  import "DPI-C" function void emb_ring_adopt(input int ring);
  import "DPI-C" function int emb_ring_word(input int ring, input int word);
  import "DPI-C" function int emb_ring_pi(input int ring);
  import "DPI-C" function int emb_ring_space(input int ring);
  import "DPI-C" function longint emb_cmd_addr(input int ring, input int index);
  import "DPI-C" function void emb_ring_abort_ok(input int ring, input int allowed);
  import "DPI-C" function void emb_js_clear();
  import "DPI-C" function void emb_js_set(input string key, input longint value);
  import "DPI-C" function void emb_js_force(input int pos, input longint value);
  import "DPI-C" function int emb_js_submit(input int ring);
  import "DPI-C" function longint emb_job_field(input int ring, input int index,
                                                input string key);
  import "DPI-C" function void emb_expect_rec(input int code, input int ring, input int data2);

  // OBSERVED TRAFFIC
  import "DPI-C" function void emb_apb_seen(input int addr, input int data, input int strb,
                                            input int slverr);
  import "DPI-C" function void emb_stream_beat(input bit [511:0] data, input bit [63:0] keep,
                                               input int last, input int tid, input int tuser);
  import "DPI-C" function void emb_errrec(input int d0, input int d1, input int d2, input int d3);

  // BACKWARD JOBS
  import "DPI-C" function void emb_bwd_enable(input int on);
  import "DPI-C" function longint emb_bwd_state_addr(input int tbl, input longint row);
  import "DPI-C" function int emb_bwd_segcap(input int dim);
  import "DPI-C" function int emb_bwd_compare();
  import "DPI-C" function int emb_bwd_updates(input int ring, input int index);
  import "DPI-C" function int emb_bwd_segments(input int ring, input int index);
  import "DPI-C" function void emb_wcount_range(input longint lo, input longint hi);
  import "DPI-C" function longint emb_wcount_beats();
  import "DPI-C" function int emb_fwd_any_seen(input int which);

  // COVERAGE SAMPLES
  import "DPI-C" function int emb_cov_jobs();
  import "DPI-C" function int emb_cov_job_field(input int i, input int field);
  import "DPI-C" function int emb_cov_table_policy(input int tbl);
  import "DPI-C" function void emb_errlog_dropped(input int count);

  // RESULTS
  import "DPI-C" function int emb_jobs_pending();
  import "DPI-C" function int emb_jobs_done();
  import "DPI-C" function int emb_stream_bags();
  import "DPI-C" function int emb_stream_tid(input int seq);
  import "DPI-C" function int emb_stream_tuser(input int seq);
  import "DPI-C" function longint emb_rec_field(input int ring, input int index,
                                                input string key);
  import "DPI-C" function void emb_fail(input string msg);
  import "DPI-C" function int emb_fail_count();
  import "DPI-C" function string emb_first_msg();
  import "DPI-C" function int emb_final_check();

endpackage
