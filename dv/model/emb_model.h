#ifndef EMB_MODEL_H
#define EMB_MODEL_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SETUP AND RANDOM NUMBERS */
void emb_model_init(int small, int seed);
void emb_model_reset(void);
int emb_rand(int n);
int emb_tb_rand(int n);
long long emb_cycle_get(void);
void emb_cycle_set(long long cycle);

/* MEMORY STORE */
long long emb_alloc(long long bytes, long long align);
void emb_region_noise(long long base, long long size);
void emb_mem_w8(long long addr, int value);
void emb_mem_w16(long long addr, int value);
void emb_mem_w32(long long addr, int value);
int emb_mem_r32(long long addr);
void emb_count_range(long long lo, long long hi);
long long emb_count_beats(void);
int emb_mem_rd_beat(int port, long long addr, svBitVecVal *data);
int emb_mem_wr_beat(int port, long long addr, const svBitVecVal *data, const svBitVecVal *strb);
int emb_mem_latency(int port, long long addr, int lat_min, int lat_max);
void emb_mem_err_rule(long long lo, long long hi, int resp, int is_write);
void emb_mem_err_clear(void);
void emb_mem_err_once(long long lo, long long hi, int resp, int count);
int emb_mem_err_once_left(void);
void emb_mem_lat_rule(long long lo, long long hi, int lat_min, int lat_max);
void emb_mem_lat_clear(void);
void emb_mem_wlat_rule(long long lo, long long hi, int lat_min, int lat_max);
int emb_mem_wr_latency(int port, long long addr);
void emb_mem_ar(int port, int id, long long addr, int len, long long valid_cycle);
void emb_mem_rdone(int port, int id, long long addr);
void emb_watch(long long lo, long long hi, long long from_cycle);
int emb_watch_violations(void);
int emb_reads_before(long long lo, long long hi, long long before);

/* TABLES, RINGS AND JOBS */
long long emb_tbl_prepare(int table, int fmt, int dim, int rows, int stride, int scale, int policy,
                          int cls, int mix);
long long emb_tbl_prepare_at(int table, long long base, int fmt, int dim, int rows, int stride,
                             int policy);
int emb_tbl_word(int table, int word);
long long emb_tbl_rows(int table);
long long emb_row_addr(int table, long long index);
void emb_ring_prepare(int ring, int size_log2);
void emb_ring_adopt(int ring);
int emb_ring_word(int ring, int word);
int emb_ring_pi(int ring);
int emb_ring_space(int ring);
long long emb_cmd_addr(int ring, int index);
void emb_ring_abort_ok(int ring, int allowed);
void emb_js_clear(void);
void emb_js_set(const char *key, long long value);
void emb_js_force(int pos, long long value);
int emb_js_submit(int ring);
long long emb_job_field(int ring, int index, const char *key);
void emb_expect_rec(int code, int ring, int data2);

/* OBSERVED TRAFFIC */
void emb_apb_seen(int addr, int data, int strb, int slverr);
void emb_stream_beat(const svBitVecVal *data, const svBitVecVal *keep, int last, int tid, int tuser);
void emb_errrec(int d0, int d1, int d2, int d3);

/* BACKWARD JOBS */
void emb_bwd_enable(int on);
long long emb_bwd_state_addr(int table, long long row);
int emb_bwd_segcap(int dim);
int emb_bwd_compare(void);
int emb_bwd_updates(int ring, int index);
int emb_bwd_segments(int ring, int index);
void emb_wcount_range(long long lo, long long hi);
long long emb_wcount_beats(void);
int emb_fwd_any_seen(int which);

/* COVERAGE SAMPLES */
int emb_cov_jobs(void);
int emb_cov_job_field(int i, int field);
int emb_cov_table_policy(int table);
void emb_errlog_dropped(int count);

/* RESULTS */
int emb_jobs_pending(void);
int emb_jobs_done(void);
int emb_stream_bags(void);
int emb_stream_tid(int seq);
int emb_stream_tuser(int seq);
long long emb_rec_field(int ring, int index, const char *key);
void emb_fail(const char *msg);
const char *emb_first_msg(void);
int emb_fail_count(void);
int emb_final_check(void);

#ifdef __cplusplus
}
#endif

#endif
