#include "emb_model.h"
#include "emb_num.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_TABLES 64
#define MAX_RINGS 8
#define PAGE_BYTES 4096
#define MAX_DIM 1024
#define MAX_MSGS 30

enum { ST_OK, ST_INDEX_FAULT, ST_ROW_FAULT, ST_CTRL_ERROR, ST_WRITE_ERROR, ST_ABORTED,
       ST_UNSUPPORTED, ST_BAD_TABLE, ST_BAD_COMMAND, ST_BAD_OFFSETS };
enum { FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4 };
enum { POOL_SUM, POOL_WSUM, POOL_MEAN, POOL_MAX };
enum { MIX_MODERATE, MIX_SPECIAL, MIX_WIDE };
enum { REG_NOISE, REG_TABLE, REG_STATE };

static const char *status_name[] = {"OK", "INDEX_FAULT", "ROW_FAULT", "CTRL_ERROR",
                                    "WRITE_ERROR", "ABORTED", "UNSUPPORTED", "BAD_TABLE",
                                    "BAD_COMMAND", "BAD_OFFSETS"};

/* BUILD AND GLOBAL STATE */
static int build_small;
static int num_ports, beat_bytes, num_tables, num_rings;
static uint64_t rng_job, rng_tb;
static uint64_t mem_seed;
static long long cycle_now;
static int fail_count;
static int reset_gen;

static uint64_t splitmix(uint64_t x)
{
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static uint64_t next_rand(uint64_t *state)
{
  *state += 0x9E3779B97F4A7C15ull;
  return splitmix(*state);
}

int emb_rand(int n) { return n <= 1 ? 0 : (int)(next_rand(&rng_job) % (uint64_t)n); }
int emb_tb_rand(int n) { return n <= 1 ? 0 : (int)(next_rand(&rng_tb) % (uint64_t)n); }
long long emb_cycle_get(void) { return cycle_now; }
void emb_cycle_set(long long cycle) { cycle_now = cycle; }

static char first_msg[400];
static void failf(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

#include <stdarg.h>
static void failf(const char *fmt, ...)
{
  va_list ap;
  fail_count++;
  if (fail_count == 1) {
    va_start(ap, fmt);
    vsnprintf(first_msg, sizeof(first_msg), fmt, ap);
    va_end(ap);
  }
  if (fail_count > MAX_MSGS) return;
  va_start(ap, fmt);
  printf("ERROR: [model @%lld] ", cycle_now);
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  fflush(stdout);
}

void emb_fail(const char *msg) { failf("%s", msg); }
const char *emb_first_msg(void) { return first_msg; }
int emb_fail_count(void) { return fail_count; }

/* SPARSE PAGE STORE */
typedef struct {
  uint64_t key;
  uint8_t *data;
} page_slot_t;

static page_slot_t *pages;
static uint64_t page_cap, page_used;

typedef struct {
  uint64_t base, size, seed;
  int kind, fmt, dim, stride, scale, mix, row_bytes;
  int bwd_watch;
} region_t;

static region_t *regions;
static int region_count, region_cap, region_last;
static uint64_t alloc_next = 0x100000000ull;

static int row_bytes_of(int fmt, int dim, int scale)
{
  int s = scale ? 8 : 4;
  switch (fmt) {
    case FMT_FP32: return 4 * dim;
    case FMT_FP16:
    case FMT_BF16: return 2 * dim;
    case FMT_INT8: return dim + s;
    case FMT_INT4: return (dim + 1) / 2 + s;
    default: return 0;
  }
}

static region_t *region_find(uint64_t addr)
{
  int i;
  if (region_last < region_count) {
    region_t *r = &regions[region_last];
    if (addr >= r->base && addr - r->base < r->size) return r;
  }
  for (i = region_count - 1; i >= 0; i--) {
    region_t *r = &regions[i];
    if (addr >= r->base && addr - r->base < r->size) {
      region_last = i;
      return r;
    }
  }
  return NULL;
}

static region_t *region_add(uint64_t base, uint64_t size, int kind)
{
  region_t *r;
  if (region_count == region_cap) {
    region_cap = region_cap ? 2 * region_cap : 256;
    regions = (region_t *)realloc(regions, sizeof(region_t) * region_cap);
  }
  r = &regions[region_count++];
  memset(r, 0, sizeof(*r));
  r->base = base;
  r->size = size;
  r->kind = kind;
  r->seed = next_rand(&rng_job);
  return r;
}

long long emb_alloc(long long bytes, long long align)
{
  uint64_t a = (uint64_t)(align < 64 ? 64 : align);
  uint64_t base = (alloc_next + a - 1) / a * a;
  alloc_next = base + (uint64_t)bytes;
  alloc_next = (alloc_next + 4095) & ~4095ull;
  alloc_next += 4096;
  return (long long)base;
}

void emb_region_noise(long long base, long long size) { region_add(base, size, REG_NOISE); }

/* GENERATED CONTENT */
static uint64_t hash3(uint64_t seed, uint64_t a, uint64_t b)
{
  return splitmix(seed ^ splitmix(a * 0x100000001B3ull + b));
}

static const uint32_t f32_special[] = {0x7FC00000u, 0x7F800001u, 0xFFC12345u, 0x7F800000u,
                                       0xFF800000u, 0x00000000u, 0x80000000u, 0x7F7FFFFFu,
                                       0x00800000u, 0x80000001u};
static const uint16_t f16_special[] = {0x7E00, 0x7C01, 0xFE55, 0x7C00, 0xFC00,
                                       0x0000, 0x8000, 0x7BFF, 0x0400, 0x8001};
static const uint16_t bf16_special[] = {0x7FC0, 0x7F81, 0xFFC5, 0x7F80, 0xFF80,
                                        0x0000, 0x8000, 0x7F7F, 0x0080, 0x8001};

static uint32_t gen_f32(uint64_t h, int mix)
{
  uint32_t sign = (uint32_t)(h >> 63) << 31;
  if (mix == MIX_WIDE) return (uint32_t)h;
  if (mix == MIX_SPECIAL && (h >> 56) % 6 == 0) {
    uint32_t pick = (uint32_t)((h >> 32) % 12);
    if (pick >= 10) return sign | ((uint32_t)h & 0x007FFFFFu) | 1u;
    return f32_special[pick];
  }
  return sign | ((uint32_t)(127 - 4 + (h >> 40) % 9) << 23) | ((uint32_t)h & 0x007FFFFFu);
}

static uint16_t gen_f16(uint64_t h, int mix)
{
  uint16_t sign = (uint16_t)((h >> 63) << 15);
  if (mix == MIX_WIDE) return (uint16_t)h;
  if (mix == MIX_SPECIAL && (h >> 56) % 6 == 0) {
    uint32_t pick = (uint32_t)((h >> 32) % 12);
    if (pick >= 10) return (uint16_t)(sign | ((uint16_t)h & 0x3FF) | 1);
    return f16_special[pick];
  }
  return (uint16_t)(sign | ((15 - 4 + (h >> 40) % 9) << 10) | ((uint16_t)h & 0x3FF));
}

static uint16_t gen_bf16(uint64_t h, int mix)
{
  uint16_t sign = (uint16_t)((h >> 63) << 15);
  if (mix == MIX_WIDE) return (uint16_t)h;
  if (mix == MIX_SPECIAL && (h >> 56) % 6 == 0) {
    uint32_t pick = (uint32_t)((h >> 32) % 12);
    if (pick >= 10) return (uint16_t)(sign | ((uint16_t)h & 0x7F) | 1);
    return bf16_special[pick];
  }
  return (uint16_t)(sign | ((127 - 4 + (h >> 40) % 9) << 7) | ((uint16_t)h & 0x7F));
}

/* Scale and bias of a quantized row. Special rows get subnormal scales. */
static uint32_t gen_meta(uint64_t h, int which, int scale_f32, int mix)
{
  int special = mix != MIX_MODERATE && (h >> 50) % 4 == 0;
  if (scale_f32) {
    if (which == 0) {
      if (special) return ((uint32_t)h & 0x007FFFFFu) | 1u;
      return ((uint32_t)(127 - 8 + (h >> 40) % 5) << 23) | ((uint32_t)h & 0x007FFFFFu);
    }
    return gen_f32(h >> 1, mix == MIX_WIDE ? MIX_MODERATE : mix);
  }
  if (which == 0) {
    if (special) return ((uint32_t)h & 0x3FF) | 1u;
    return (uint32_t)(((15 - 8 + (h >> 40) % 5) << 10) | ((uint32_t)h & 0x3FF));
  }
  return gen_f16(h >> 1, mix == MIX_WIDE ? MIX_MODERATE : mix);
}

static uint8_t gen_byte(uint64_t addr)
{
  region_t *r = region_find(addr);
  uint64_t off, row;
  int o;
  if (!r) return (uint8_t)hash3(mem_seed, addr >> 3, 0) >> ((addr & 7) * 8);
  if (r->kind == REG_NOISE) return (uint8_t)(hash3(r->seed, addr >> 3, 1) >> ((addr & 7) * 8));
  if (r->kind == REG_STATE) {
    uint64_t h = hash3(r->seed, (addr - r->base) >> 2, 3);
    uint32_t v = ((uint32_t)(127 - 4 + (h >> 40) % 9) << 23) | ((uint32_t)h & 0x007FFFFFu);
    return (uint8_t)(v >> (((addr - r->base) & 3) * 8));
  }
  off = addr - r->base;
  row = off / (uint64_t)r->stride;
  o = (int)(off % (uint64_t)r->stride);
  if (o >= r->row_bytes) return (uint8_t)(hash3(r->seed, off >> 3, 2) >> ((off & 7) * 8));
  switch (r->fmt) {
    case FMT_FP32: return (uint8_t)(gen_f32(hash3(r->seed, row, o >> 2), r->mix) >> ((o & 3) * 8));
    case FMT_FP16: return (uint8_t)(gen_f16(hash3(r->seed, row, o >> 1), r->mix) >> ((o & 1) * 8));
    case FMT_BF16: return (uint8_t)(gen_bf16(hash3(r->seed, row, o >> 1), r->mix) >> ((o & 1) * 8));
    default: {
      int codes = r->fmt == FMT_INT8 ? r->dim : (r->dim + 1) / 2;
      int m, esize;
      if (o < codes) return (uint8_t)hash3(r->seed, row, o);
      m = o - codes;
      esize = r->scale ? 4 : 2;
      return (uint8_t)(gen_meta(hash3(r->seed, row, 5000 + m / esize), m / esize, r->scale, r->mix) >>
                       ((m % esize) * 8));
    }
  }
}

static uint8_t *page_get(uint64_t addr, int create)
{
  uint64_t key = (addr >> 12) + 1;
  uint64_t i;
  if (page_cap == 0 || (create && 2 * (page_used + 1) > page_cap)) {
    uint64_t old_cap = page_cap, j;
    page_slot_t *old = pages;
    page_cap = page_cap ? 2 * page_cap : 65536;
    pages = (page_slot_t *)calloc(page_cap, sizeof(page_slot_t));
    for (j = 0; j < old_cap; j++) {
      if (old[j].key) {
        uint64_t k = splitmix(old[j].key) & (page_cap - 1);
        while (pages[k].key) k = (k + 1) & (page_cap - 1);
        pages[k] = old[j];
      }
    }
    free(old);
  }
  i = splitmix(key) & (page_cap - 1);
  while (pages[i].key) {
    if (pages[i].key == key) return pages[i].data;
    i = (i + 1) & (page_cap - 1);
  }
  if (!create) return NULL;
  {
    uint64_t base = addr & ~4095ull;
    int b;
    uint8_t *d = (uint8_t *)malloc(PAGE_BYTES);
    for (b = 0; b < PAGE_BYTES; b++) d[b] = gen_byte(base + b);
    pages[i].key = key;
    pages[i].data = d;
    page_used++;
    return d;
  }
}

static uint8_t mem_rd8(uint64_t addr)
{
  uint8_t *p = page_get(addr, 0);
  return p ? p[addr & 4095] : gen_byte(addr);
}

static void mem_read(uint64_t addr, int n, uint8_t *buf)
{
  int i = 0;
  while (i < n) {
    uint8_t *p = page_get(addr + i, 0);
    int in_page = PAGE_BYTES - (int)((addr + i) & 4095);
    int take = n - i < in_page ? n - i : in_page;
    if (p) {
      memcpy(buf + i, p + ((addr + i) & 4095), take);
    } else {
      int j;
      for (j = 0; j < take; j++) buf[i + j] = gen_byte(addr + i + j);
    }
    i += take;
  }
}

static void mem_wr8(uint64_t addr, uint8_t v) { page_get(addr, 1)[addr & 4095] = v; }

static uint64_t mem_le(uint64_t addr, int n)
{
  uint8_t b[8];
  uint64_t v = 0;
  int i;
  mem_read(addr, n, b);
  for (i = n - 1; i >= 0; i--) v = (v << 8) | b[i];
  return v;
}

static void mem_wle(uint64_t addr, uint64_t v, int n)
{
  int i;
  for (i = 0; i < n; i++) mem_wr8(addr + i, (uint8_t)(v >> (8 * i)));
}

void emb_mem_w8(long long addr, int value) { mem_wr8((uint64_t)addr, (uint8_t)value); }
void emb_mem_w16(long long addr, int value) { mem_wle((uint64_t)addr, (uint16_t)value, 2); }
void emb_mem_w32(long long addr, int value) { mem_wle((uint64_t)addr, (uint32_t)value, 4); }
int emb_mem_r32(long long addr) { return (int)mem_le((uint64_t)addr, 4); }

/* ERROR AND LATENCY RULES */
typedef struct {
  uint64_t lo, hi;
  int resp, is_write, lat_min, lat_max;
} rule_t;

static rule_t err_rules[256];
static int err_rule_count;
static rule_t lat_rules[64];
static int lat_rule_count;
static rule_t wlat_rules[64];
static int wlat_rule_count;

void emb_mem_err_rule(long long lo, long long hi, int resp, int is_write)
{
  if (err_rule_count < 256) {
    rule_t *r = &err_rules[err_rule_count++];
    r->lo = (uint64_t)lo;
    r->hi = (uint64_t)hi;
    r->resp = resp;
    r->is_write = is_write;
  }
}

void emb_mem_err_clear(void) { err_rule_count = 0; }

void emb_mem_lat_rule(long long lo, long long hi, int lat_min, int lat_max)
{
  if (lat_rule_count < 64) {
    rule_t *r = &lat_rules[lat_rule_count++];
    r->lo = (uint64_t)lo;
    r->hi = (uint64_t)hi;
    r->lat_min = lat_min;
    r->lat_max = lat_max;
  }
}

void emb_mem_wlat_rule(long long lo, long long hi, int lat_min, int lat_max)
{
  if (wlat_rule_count < 64) {
    rule_t *r = &wlat_rules[wlat_rule_count++];
    r->lo = (uint64_t)lo;
    r->hi = (uint64_t)hi;
    r->lat_min = lat_min;
    r->lat_max = lat_max;
  }
}

void emb_mem_lat_clear(void)
{
  lat_rule_count = 0;
  wlat_rule_count = 0;
}

/* Response for the bytes [lo, hi) as seen by whole beats */
static int rule_resp(uint64_t lo, uint64_t hi, int is_write)
{
  int i;
  uint64_t blo, bhi;
  if (hi <= lo) return 0;
  blo = lo & ~(uint64_t)(beat_bytes - 1);
  bhi = (hi + beat_bytes - 1) & ~(uint64_t)(beat_bytes - 1);
  for (i = 0; i < err_rule_count; i++) {
    rule_t *r = &err_rules[i];
    if (r->is_write == is_write && r->lo < bhi && r->hi > blo) return r->resp;
  }
  return 0;
}

/* ONE-SHOT READ ERRORS */
/* A one-shot rule fails the next reads of its range and then lets them pass. Which reads failed is
   learned from the error log, so the jobs submitted while such a rule exists are checked at the
   end of the test, when every record has been drained. */
typedef struct {
  uint64_t lo, hi;
  int resp, left;
} once_t;

static once_t once_rules[16];
static int once_count;
static int final_phase;

void emb_mem_err_once(long long lo, long long hi, int resp, int count)
{
  if (once_count < 16) {
    once_t *o = &once_rules[once_count++];
    o->lo = (uint64_t)lo;
    o->hi = (uint64_t)hi;
    o->resp = resp;
    o->left = count;
  }
}

int emb_mem_err_once_left(void)
{
  int i, n = 0;
  for (i = 0; i < once_count; i++) n += once_rules[i].left;
  return n;
}

static int once_hit(uint64_t lo, uint64_t hi)
{
  int i;
  uint64_t blo = lo & ~(uint64_t)(beat_bytes - 1);
  uint64_t bhi = (hi + beat_bytes - 1) & ~(uint64_t)(beat_bytes - 1);
  for (i = 0; i < once_count; i++)
    if (once_rules[i].lo < bhi && once_rules[i].hi > blo) return 1;
  return 0;
}

int emb_mem_latency(int port, long long addr, int lat_min, int lat_max)
{
  int i;
  (void)port;
  for (i = 0; i < lat_rule_count; i++) {
    if ((uint64_t)addr >= lat_rules[i].lo && (uint64_t)addr < lat_rules[i].hi) {
      lat_min = lat_rules[i].lat_min;
      lat_max = lat_rules[i].lat_max;
      break;
    }
  }
  return lat_min + emb_tb_rand(lat_max - lat_min + 1);
}

/* Write response delay of a burst, -1 when no rule covers its address */
int emb_mem_wr_latency(int port, long long addr)
{
  int i;
  (void)port;
  for (i = 0; i < wlat_rule_count; i++)
    if ((uint64_t)addr >= wlat_rules[i].lo && (uint64_t)addr < wlat_rules[i].hi)
      return wlat_rules[i].lat_min + emb_tb_rand(wlat_rules[i].lat_max - wlat_rules[i].lat_min + 1);
  return -1;
}

/* BURST TRACKING */
typedef struct {
  int port, id;
  uint64_t addr;
  int len;
  long long valid_cycle;
} burst_t;

static burst_t *bursts;
static int burst_count, burst_cap;
static uint64_t watch_lo, watch_hi;
static long long watch_from = -1;
static int watch_bad;

void emb_mem_ar(int port, int id, long long addr, int len, long long valid_cycle)
{
  if (burst_count == burst_cap) {
    burst_cap = burst_cap ? 2 * burst_cap : 1024;
    bursts = (burst_t *)realloc(bursts, sizeof(burst_t) * burst_cap);
  }
  bursts[burst_count].port = port;
  bursts[burst_count].id = id;
  bursts[burst_count].addr = (uint64_t)addr;
  bursts[burst_count].len = len;
  bursts[burst_count].valid_cycle = valid_cycle;
  burst_count++;
  if (watch_from >= 0 && (uint64_t)addr >= watch_lo && (uint64_t)addr < watch_hi &&
      valid_cycle > watch_from) {
    watch_bad++;
    failf("read at 0x%llx (port %d id 0x%02x) issued at cycle %lld after the watch began at %lld",
          (long long)addr, port, id, valid_cycle, watch_from);
  }
}

void emb_mem_rdone(int port, int id, long long addr)
{
  int i;
  (void)addr;
  for (i = 0; i < burst_count; i++) {
    if (bursts[i].port == port && bursts[i].id == id) {
      memmove(&bursts[i], &bursts[i + 1], sizeof(burst_t) * (burst_count - i - 1));
      burst_count--;
      return;
    }
  }
  failf("read data on port %d for id 0x%02x without a burst", port, id);
}

void emb_watch(long long lo, long long hi, long long from_cycle)
{
  watch_lo = (uint64_t)lo;
  watch_hi = (uint64_t)hi;
  watch_from = from_cycle;
}

/* Read bursts in [lo, hi) issued before a cycle and not yet returned */
int emb_reads_before(long long lo, long long hi, long long before)
{
  int i, n = 0;
  for (i = 0; i < burst_count; i++)
    if (bursts[i].addr >= (uint64_t)lo && bursts[i].addr < (uint64_t)hi && bursts[i].valid_cycle < before)
      n++;
  return n;
}

/* Bursts outstanding in the watched range */
int emb_watch_violations(void)
{
  int i, n = 0;
  for (i = 0; i < burst_count; i++)
    if (bursts[i].addr >= watch_lo && bursts[i].addr < watch_hi) n++;
  return n;
}

/* DESCRIPTORS AND EPOCHS */
typedef struct {
  uint32_t w[6];
} shadow_t;

typedef struct {
  uint64_t base;
  uint32_t rows;
  int dim, stride, fmt, scale, policy, cls, valid, row_bytes;
} desc_t;

static shadow_t shadow[MAX_TABLES];
static uint64_t shadow_dirty;
static desc_t **epochs;
static int epoch_count, epoch_cap;
static shadow_t prepared[MAX_TABLES];
static int prepared_mix[MAX_TABLES];

static desc_t decode_desc(const shadow_t *s)
{
  desc_t d;
  int st;
  memset(&d, 0, sizeof(d));
  d.base = ((uint64_t)(s->w[1] & 0xFFFF) << 32) | s->w[0];
  d.rows = s->w[2];
  d.dim = (int)(s->w[3] & 0x7FF);
  d.stride = (int)(s->w[4] & 0xFFFFF);
  d.fmt = (int)(s->w[5] & 7);
  d.scale = (int)((s->w[5] >> 4) & 1);
  d.policy = (int)((s->w[5] >> 8) & 1);
  d.cls = (int)((s->w[5] >> 16) & 7);
  d.row_bytes = row_bytes_of(d.fmt, d.dim, d.scale);
  st = d.stride;
  d.valid = (d.base & 4095) == 0 && d.dim >= 4 && d.dim <= 1024 && d.fmt <= 4 &&
            (st == 8 || st == 16 || st == 32 || (st > 0 && st % 64 == 0)) && st >= d.row_bytes;
  return d;
}

static void epoch_push(const desc_t *set)
{
  desc_t *d = (desc_t *)malloc(sizeof(desc_t) * MAX_TABLES);
  memcpy(d, set, sizeof(desc_t) * MAX_TABLES);
  if (epoch_count == epoch_cap) {
    epoch_cap = epoch_cap ? 2 * epoch_cap : 64;
    epochs = (desc_t **)realloc(epochs, sizeof(desc_t *) * epoch_cap);
  }
  epochs[epoch_count++] = d;
}

long long emb_tbl_prepare(int table, int fmt, int dim, int rows, int stride, int scale,
                          int policy, int cls, int mix)
{
  int rb = row_bytes_of(fmt, dim, scale);
  uint64_t base;
  region_t *r;
  if (stride == 0) stride = rb <= 8 ? 8 : rb <= 16 ? 16 : rb <= 32 ? 32 : (rb + 63) / 64 * 64;
  if (stride < 0) stride = (rb + 63) / 64 * 64 + 64 * (-stride - 1);
  base = (uint64_t)emb_alloc((long long)(uint32_t)rows * stride + 4096, 4096);
  r = region_add(base, (uint64_t)(uint32_t)rows * stride + 4096, REG_TABLE);
  r->fmt = fmt;
  r->dim = dim;
  r->stride = stride;
  r->scale = scale;
  r->mix = mix;
  r->row_bytes = rb;
  prepared[table].w[0] = (uint32_t)base;
  prepared[table].w[1] = (uint32_t)(base >> 32);
  prepared[table].w[2] = (uint32_t)rows;
  prepared[table].w[3] = (uint32_t)dim;
  prepared[table].w[4] = (uint32_t)stride;
  prepared[table].w[5] = (uint32_t)(fmt | (scale << 4) | (policy << 8) | (cls << 16));
  prepared_mix[table] = mix;
  return (long long)base;
}

/* Descriptor over memory that is already there, such as another job's output */
long long emb_tbl_prepare_at(int table, long long base, int fmt, int dim, int rows, int stride,
                             int policy)
{
  prepared[table].w[0] = (uint32_t)base;
  prepared[table].w[1] = (uint32_t)((uint64_t)base >> 32);
  prepared[table].w[2] = (uint32_t)rows;
  prepared[table].w[3] = (uint32_t)dim;
  prepared[table].w[4] = (uint32_t)stride;
  prepared[table].w[5] = (uint32_t)(fmt | (policy << 8));
  return base;
}

int emb_tbl_word(int table, int word) { return (int)prepared[table].w[word]; }
long long emb_tbl_rows(int table) { return (long long)prepared[table].w[2]; }

long long emb_row_addr(int table, long long index)
{
  uint64_t base = ((uint64_t)(prepared[table].w[1] & 0xFFFF) << 32) | prepared[table].w[0];
  return (long long)(base + (uint64_t)index * prepared[table].w[4]);
}

/* RINGS AND JOBS */
typedef struct {
  int code, bag, pos, must, fault, matched;
} event_t;

typedef struct {
  uint8_t cmd[64];
  int ring, k, state, status, tag, bags, zrows, epoch, slot;
  uint32_t first_seq, cookie;
  int checked, stream_deferred;
  event_t *ev;
  int nev, ev_cap;
  int need_fault_code;
  int fault_seen;
  int fwd_any;
  int own_check;
  struct bwd_job *bwd;
  int late_check;
  int cpl_write_error;
} job_t;

typedef struct {
  uint64_t cmd_base, cpl_base;
  int size;
  uint32_t prep_w[5];
  int sub_next;
  int cpl_next;
  int abort_ok;
  job_t *jobs[65536];
} ring_t;

static ring_t *rings[MAX_RINGS];

static void bwd_submit_gradients(uint64_t *grad, uint64_t *gstride, long long nb);
static void bwd_submit(job_t *j);
static void bwd_check_job(job_t *j);
static void bwd_final_check(void);
static void bwd_clear(void);
static uint64_t wcount_lo, wcount_hi;
static long long wcount_beats;

/* Backward commands complete with UNSUPPORTED while the specification says the path is not built.
   The backward tests turn the backward model on. */
static int bwd_enabled;

void emb_bwd_enable(int on) { bwd_enabled = on; }

typedef struct {
  int code, ring, data2, matched;
} expect_t;

static expect_t expects[64];
static int expect_count;

void emb_expect_rec(int code, int ring, int data2)
{
  if (expect_count < 64) {
    expects[expect_count].code = code;
    expects[expect_count].ring = ring;
    expects[expect_count].data2 = data2;
    expects[expect_count].matched = 0;
    expect_count++;
  }
}

static int ring_size(int r) { return rings[r]->size ? rings[r]->size : 1; }

void emb_ring_prepare(int ring, int size_log2)
{
  ring_t *r = rings[ring];
  uint64_t cmd = (uint64_t)emb_alloc(64ll << size_log2, 4096);
  uint64_t cpl = (uint64_t)emb_alloc(32ll << size_log2, 4096);
  r->prep_w[0] = (uint32_t)cmd;
  r->prep_w[1] = (uint32_t)(cmd >> 32);
  r->prep_w[2] = (uint32_t)cpl;
  r->prep_w[3] = (uint32_t)(cpl >> 32);
  r->prep_w[4] = (uint32_t)size_log2;
}

void emb_ring_adopt(int ring)
{
  ring_t *r = rings[ring];
  r->cmd_base = ((uint64_t)r->prep_w[1] << 32) | r->prep_w[0];
  r->cpl_base = ((uint64_t)r->prep_w[3] << 32) | r->prep_w[2];
  r->size = (int)r->prep_w[4];
}

int emb_ring_word(int ring, int word) { return (int)rings[ring]->prep_w[word]; }
int emb_ring_pi(int ring) { return rings[ring]->sub_next & 0xFFFF; }

int emb_ring_space(int ring)
{
  int used = (rings[ring]->sub_next - rings[ring]->cpl_next) & 0xFFFF;
  return (1 << ring_size(ring)) - used;
}

long long emb_cmd_addr(int ring, int index)
{
  return (long long)(rings[ring]->cmd_base + 64ull * (uint64_t)(index & ((1 << ring_size(ring)) - 1)));
}

void emb_ring_abort_ok(int ring, int allowed) { rings[ring]->abort_ok = allowed; }

/* JOB SPECIFICATION */
typedef struct {
  long long op, table, nbags, len_min, len_max, pool, ofmt, idx64, wflag, mem, irq, barrier;
  long long oor_pct, empty_pct, repeat_pct, idx_lo, idx_hi, ostride, off0;
  long long bad_offsets, big_offset, misalign, wmix, opcode_raw;
  long long opt, lr, eps, gstride, fwd_any, lean, gmix, gerr_bag, out, own_check;
} jobspec_t;

static jobspec_t js;
#define JS_FORCE_MAX 256
static int js_force_pos[JS_FORCE_MAX];
static long long js_force_val[JS_FORCE_MAX];
static int js_force_count;

void emb_js_clear(void)
{
  memset(&js, 0, sizeof(js));
  js.op = 1;
  js.nbags = 4;
  js.len_min = 1;
  js.len_max = 8;
  js.idx_hi = -1;
  js.bad_offsets = -1;
  js.big_offset = -1;
  js.opcode_raw = -1;
  js.lr = 0x3D4CCCCD;
  js.eps = 0x358637BD;
  js.gerr_bag = -1;
  js_force_count = 0;
}

void emb_js_set(const char *key, long long v)
{
  struct {
    const char *name;
    long long *field;
  } keys[] = {{"op", &js.op},           {"table", &js.table},
              {"nbags", &js.nbags},     {"len_min", &js.len_min},
              {"len_max", &js.len_max}, {"pool", &js.pool},
              {"ofmt", &js.ofmt},       {"idx64", &js.idx64},
              {"wflag", &js.wflag},     {"mem", &js.mem},
              {"irq", &js.irq},         {"barrier", &js.barrier},
              {"oor_pct", &js.oor_pct}, {"empty_pct", &js.empty_pct},
              {"repeat_pct", &js.repeat_pct}, {"idx_lo", &js.idx_lo},
              {"idx_hi", &js.idx_hi},   {"ostride", &js.ostride},
              {"off0", &js.off0},       {"bad_offsets", &js.bad_offsets},
              {"big_offset", &js.big_offset}, {"misalign", &js.misalign},
              {"wmix", &js.wmix},       {"opcode_raw", &js.opcode_raw},
              {"opt", &js.opt},         {"lr", &js.lr},
              {"eps", &js.eps},         {"gstride", &js.gstride},
              {"fwd_any", &js.fwd_any}, {"lean", &js.lean},
              {"gmix", &js.gmix},       {"gerr_bag", &js.gerr_bag},
              {"out", &js.out},         {"own_check", &js.own_check}};
  unsigned i;
  for (i = 0; i < sizeof(keys) / sizeof(keys[0]); i++) {
    if (!strcmp(keys[i].name, key)) {
      *keys[i].field = v;
      return;
    }
  }
  failf("unknown job field %s", key);
}

void emb_js_force(int pos, long long value)
{
  if (js_force_count == JS_FORCE_MAX) {
    failf("more than %d forced indices in one job", JS_FORCE_MAX);
    return;
  }
  js_force_pos[js_force_count] = pos;
  js_force_val[js_force_count] = value;
  js_force_count++;
}

static void cmd_put(uint8_t *c, int at, uint64_t v, int n)
{
  int i;
  for (i = 0; i < n; i++) c[at + i] = (uint8_t)(v >> (8 * i));
}

static uint64_t cmd_get(const uint8_t *c, int at, int n)
{
  uint64_t v = 0;
  int i;
  for (i = n - 1; i >= 0; i--) v = (v << 8) | c[at + i];
  return v;
}

int emb_js_submit(int ring)
{
  ring_t *r = rings[ring];
  job_t *j;
  int k, isize = js.idx64 ? 8 : 4, b, i;
  long long nb = js.nbags, total = 0, rows_hi, rows_lo;
  long long *len;
  uint64_t offs, idx, wgt = 0, out = 0, ostride = 0, pos;
  uint8_t *c;
  if (emb_ring_space(ring) <= 0) return -1;
  k = r->sub_next & 0xFFFF;
  j = r->jobs[k];
  if (j) {
    free(j->ev);
    free(j);
  }
  j = (job_t *)calloc(1, sizeof(job_t));
  r->jobs[k] = j;
  j->ring = ring;
  j->k = k;
  j->state = 1;
  j->cookie = ((uint32_t)(reset_gen & 0xFFF) << 20) | ((uint32_t)ring << 16) | (uint32_t)k;
  j->late_check = once_count > 0;
  c = j->cmd;

  /* bag lengths */
  len = (long long *)calloc((size_t)nb + 1, sizeof(long long));
  for (b = 0; b < nb; b++) {
    if (js.empty_pct && emb_rand(100) < js.empty_pct) len[b] = 0;
    else len[b] = js.len_min + emb_rand((int)(js.len_max - js.len_min + 1));
    total += len[b];
  }

  /* offsets, indices, weights */
  offs = (uint64_t)emb_alloc((nb + 1) * isize, 64);
  idx = (uint64_t)emb_alloc((js.off0 + total) * isize + 64, 64);
  pos = (uint64_t)js.off0;
  for (b = 0; b <= nb; b++) {
    uint64_t o = pos;
    if (b == js.bad_offsets && b > 0)
      o = mem_le(offs + (uint64_t)(b - 1) * isize, isize) - 1 - (uint64_t)emb_rand(2);
    if (b == js.big_offset) o = 0x100000000ull + pos;
    mem_wle(offs + (uint64_t)b * isize, o, isize);
    if (b < nb) pos += (uint64_t)len[b];
  }
  rows_lo = js.idx_lo;
  rows_hi = js.idx_hi >= 0 ? js.idx_hi : (long long)(uint32_t)emb_tbl_rows((int)js.table);
  if (rows_hi <= rows_lo) rows_hi = rows_lo + 1;
  for (i = 0; i < total; i++) {
    long long v;
    uint64_t at = idx + (uint64_t)(js.off0 + i) * isize;
    int f;
    if (i > 0 && js.repeat_pct && emb_rand(100) < js.repeat_pct)
      v = (long long)mem_le(at - isize * (1 + emb_rand(i < 4 ? i : 4)), isize);
    else if (js.oor_pct && emb_rand(100) < js.oor_pct)
      v = emb_rand(2) ? -1 - emb_rand(1000) : (long long)(uint32_t)emb_tbl_rows((int)js.table) + emb_rand(1000);
    else
      v = rows_lo + (long long)(next_rand(&rng_job) % (uint64_t)(rows_hi - rows_lo));
    if (!js.idx64) v = (int32_t)v;
    for (f = 0; f < js_force_count; f++)
      if (js_force_pos[f] == i) v = js_force_val[f];
    mem_wle(at, (uint64_t)v, isize);
  }
  if (js.wflag || js.pool == POOL_WSUM) {
    wgt = (uint64_t)emb_alloc((js.off0 + total) * 4 + 64, 64);
    for (i = 0; i < total; i++) {
      uint64_t h = next_rand(&rng_job);
      uint32_t w = js.wmix ? gen_f32(h, MIX_SPECIAL) : gen_f32(h, MIX_MODERATE);
      mem_wle(wgt + (uint64_t)(js.off0 + i) * 4, w, 4);
    }
  }
  if (js.op == 2 && bwd_enabled) bwd_submit_gradients(&out, &ostride, nb);
  if (js.mem && js.op != 2) {
    ostride = js.ostride ? (uint64_t)js.ostride : 4096;
    if (js.out) {
      /* output over memory that is already there, such as the rows of a table */
      out = (uint64_t)js.out;
    } else {
      out = (uint64_t)emb_alloc((long long)(nb ? nb : 1) * (long long)ostride, 4096);
      region_add(out, (uint64_t)(nb ? nb : 1) * ostride, REG_NOISE);
    }
  }
  free(len);

  /* misplaced fields for dispatch checks */
  if (js.misalign == 1) offs += 2;
  if (js.misalign == 2) idx += 2;
  if (js.misalign == 3) out += 32;
  if (js.misalign == 4 && js.op != 2) ostride = 16;

  memset(c, 0, 64);
  c[0] = (uint8_t)(js.opcode_raw >= 0 ? js.opcode_raw : js.op);
  c[1] = (uint8_t)((js.barrier ? 1 : 0) | (js.idx64 ? 2 : 0) | (js.wflag ? 4 : 0) |
                   (js.mem ? 8 : 0) | (js.irq ? 16 : 0));
  c[2] = (uint8_t)js.table;
  c[3] = (uint8_t)((js.pool & 3) | ((js.ofmt & 3) << 2));
  cmd_put(c, 0x04, (uint64_t)nb, 4);
  cmd_put(c, 0x08, offs, 8);
  cmd_put(c, 0x10, idx, 8);
  cmd_put(c, 0x18, wgt, 8);
  cmd_put(c, 0x20, out, 8);
  cmd_put(c, 0x28, ostride, 4);
  cmd_put(c, 0x2C, j->cookie, 4);
  j->fwd_any = (int)js.fwd_any;
  j->own_check = (int)js.own_check;
  if (js.op == 2 && bwd_enabled) bwd_submit(j);
  for (i = 0; i < 64; i++) mem_wr8((uint64_t)emb_cmd_addr(ring, k) + i, c[i]);
  r->sub_next = (r->sub_next + 1) & 0xFFFF;
  return k;
}

long long emb_job_field(int ring, int index, const char *key)
{
  job_t *j = rings[ring]->jobs[index & 0xFFFF];
  if (!j) return -1;
  if (!strcmp(key, "offs")) return (long long)cmd_get(j->cmd, 0x08, 8);
  if (!strcmp(key, "idx")) return (long long)cmd_get(j->cmd, 0x10, 8);
  if (!strcmp(key, "wgt")) return (long long)cmd_get(j->cmd, 0x18, 8);
  if (!strcmp(key, "out")) return (long long)cmd_get(j->cmd, 0x20, 8);
  if (!strcmp(key, "nbags")) return (long long)cmd_get(j->cmd, 0x04, 4);
  if (!strcmp(key, "state")) return j->state;
  failf("unknown job key %s", key);
  return -1;
}

long long emb_rec_field(int ring, int index, const char *key)
{
  job_t *j = rings[ring]->jobs[index & 0xFFFF];
  if (!j || j->state != 2) return -1;
  if (!strcmp(key, "status")) return j->status;
  if (!strcmp(key, "bags")) return j->bags;
  if (!strcmp(key, "epoch")) return j->epoch;
  if (!strcmp(key, "seq")) return j->first_seq;
  if (!strcmp(key, "tag")) return j->tag;
  if (!strcmp(key, "zrows")) return j->zrows;
  if (!strcmp(key, "slot")) return j->slot;
  failf("unknown record key %s", key);
  return -1;
}

/* STREAM BAGS */
typedef struct {
  int tid, tuser, bytes, used;
  uint8_t *data;
} sbag_t;

static sbag_t *sbags;
static int sbag_count, sbag_cap;
static uint8_t sbag_buf[MAX_DIM * 4 + 64];
static int sbag_open, sbag_bytes, sbag_tid, sbag_tuser, sbag_short;

void emb_stream_beat(const svBitVecVal *data, const svBitVecVal *keep, int last, int tid, int tuser)
{
  int i, kept = 0, contiguous = 1;
  uint64_t kmask = ((uint64_t)keep[1] << 32) | keep[0];
  if (!sbag_open) {
    if (!(tuser & 0x80)) failf("stream bag %d starts without the first-beat flag", sbag_count);
    sbag_open = 1;
    sbag_bytes = 0;
    sbag_tid = tid;
    sbag_tuser = tuser & 0x7F;
    sbag_short = 0;
  } else {
    if (tuser & 0x80) failf("stream bag %d has the first-beat flag on a later beat", sbag_count);
    if (tid != sbag_tid || (tuser & 0x7F) != sbag_tuser)
      failf("stream bag %d changes TID/TUSER within the bag (%d/%02x then %d/%02x)", sbag_count,
            sbag_tid, sbag_tuser, tid, tuser & 0x7F);
  }
  if (sbag_short) failf("stream bag %d has a partial TKEEP before its last beat", sbag_count);
  for (i = 0; i < 64; i++) {
    if ((kmask >> i) & 1) {
      if (!contiguous) failf("stream bag %d has a TKEEP with holes", sbag_count);
      kept++;
    } else {
      contiguous = 0;
    }
  }
  if (kept < 64) sbag_short = 1;
  if (sbag_bytes + 64 <= (int)sizeof(sbag_buf)) {
    for (i = 0; i < 64; i++) sbag_buf[sbag_bytes + i] = (uint8_t)(data[i / 4] >> ((i % 4) * 8));
  } else {
    failf("stream bag %d longer than any bag", sbag_count);
  }
  sbag_bytes += kept;
  if (last) {
    sbag_t *s;
    if (sbag_count == sbag_cap) {
      sbag_cap = sbag_cap ? 2 * sbag_cap : 4096;
      sbags = (sbag_t *)realloc(sbags, sizeof(sbag_t) * sbag_cap);
    }
    s = &sbags[sbag_count++];
    s->tid = sbag_tid;
    s->tuser = sbag_tuser;
    s->bytes = sbag_bytes;
    s->used = 0;
    s->data = (uint8_t *)malloc(sbag_bytes > 0 ? sbag_bytes : 1);
    memcpy(s->data, sbag_buf, sbag_bytes > (int)sizeof(sbag_buf) ? sizeof(sbag_buf) : (size_t)sbag_bytes);
    sbag_open = 0;
  }
}

int emb_stream_bags(void) { return sbag_count; }
int emb_stream_tid(int seq) { return seq < sbag_count ? sbags[seq].tid : -1; }
int emb_stream_tuser(int seq) { return seq < sbag_count ? sbags[seq].tuser : -1; }

/* BAG COMPUTATION */
typedef struct {
  uint32_t acc[MAX_DIM];
  int n, zeros, fault_row, fault_index, ctrl;
} bagres_t;

static uint32_t elem_of(const desc_t *d, const uint8_t *row, int e)
{
  switch (d->fmt) {
    case FMT_FP32: {
      uint32_t v = (uint32_t)row[4 * e] | ((uint32_t)row[4 * e + 1] << 8) |
                   ((uint32_t)row[4 * e + 2] << 16) | ((uint32_t)row[4 * e + 3] << 24);
      return ((v & 0x7FFFFFFFu) > 0x7F800000u) ? 0x7FC00000u : v;
    }
    case FMT_FP16: return emb_f16_to_f32((uint16_t)(row[2 * e] | (row[2 * e + 1] << 8)));
    case FMT_BF16: return emb_bf16_to_f32((uint16_t)(row[2 * e] | (row[2 * e + 1] << 8)));
    default: {
      int codes = d->fmt == FMT_INT8 ? d->dim : (d->dim + 1) / 2;
      const uint8_t *m = row + codes;
      uint32_t scale, bias, q;
      if (d->scale) {
        scale = (uint32_t)m[0] | ((uint32_t)m[1] << 8) | ((uint32_t)m[2] << 16) | ((uint32_t)m[3] << 24);
        bias = (uint32_t)m[4] | ((uint32_t)m[5] << 8) | ((uint32_t)m[6] << 16) | ((uint32_t)m[7] << 24);
      } else {
        scale = emb_f16_to_f32((uint16_t)(m[0] | (m[1] << 8)));
        bias = emb_f16_to_f32((uint16_t)(m[2] | (m[3] << 8)));
      }
      if (d->fmt == FMT_INT8) q = row[e];
      else q = (e & 1) ? (row[e / 2] >> 4) : (row[e / 2] & 15);
      return emb_dequant(q, scale, bias);
    }
  }
}

typedef struct {
  job_t *j;
  const desc_t *d;
  int isize, pool, ofmt, mem, wflag, nb, osize, bag_bytes;
  uint64_t offs, idx, wgt, out, ostride;
  uint64_t *o;
  int bad_bag;
  int ctrl_code;
  int first_index_fault_bag, first_row_fault_bag;
  int zero_total;
  int write_errs;
  uint8_t *write_err; /* per bag, the bag's write fails */
} jobctx_t;

static int bwd_fwd_any_ok(jobctx_t *x, int b, const uint8_t *got, int got_bytes);
static int fwd_any_seen[4];
static void cov_job_add(const job_t *j);

static void add_event(job_t *j, int code, int bag, int pos, int must, int fault)
{
  event_t *e;
  if (j->nev == j->ev_cap) {
    j->ev_cap = j->ev_cap ? 2 * j->ev_cap : 16;
    j->ev = (event_t *)realloc(j->ev, sizeof(event_t) * j->ev_cap);
  }
  e = &j->ev[j->nev++];
  e->code = code;
  e->bag = bag;
  e->pos = pos;
  e->must = must;
  e->fault = fault;
  e->matched = 0;
}

static int logged_row_error(const job_t *j, int bag, int pos);

/* Expected vector of bag b. Returns 0 when the bag can only be closed. */
static int bag_compute(jobctx_t *x, int b, bagres_t *res, int record)
{
  const desc_t *d = x->d;
  uint64_t k, k0 = x->o[b], k1 = x->o[b + 1];
  static uint8_t row[4200];
  int e, i = 0, exact = 1;
  res->n = (int)(k1 - k0);
  res->zeros = 0;
  for (e = 0; e < d->dim; e++) res->acc[e] = 0;
  for (k = k0; k < k1; k++, i++) {
    int64_t index;
    uint32_t w = 0x3F800000u;
    int zero = 0, resp;
    if (x->isize == 8) index = (int64_t)mem_le(x->idx + k * 8, 8);
    else index = (int32_t)mem_le(x->idx + k * 4, 4);
    if (x->pool == POOL_WSUM) w = (uint32_t)mem_le(x->wgt + k * 4, 4);
    if (index < 0 || (uint64_t)index >= d->rows) {
      if (d->policy) {
        if (record) add_event(x->j, 1, b, (int)k, 0, 1);
        if (x->first_index_fault_bag < 0) x->first_index_fault_bag = b;
        exact = 0;
        /* expansion stops at a faulting index */
        break;
      }
      zero = 1;
      if (record) add_event(x->j, 1, b, (int)k, 1, 0);
    } else {
      uint64_t ra = d->base + (uint64_t)index * (uint64_t)d->stride;
      resp = rule_resp(ra, ra + (uint64_t)d->row_bytes, 0);
      if (resp < 2 && once_hit(ra, ra + (uint64_t)d->row_bytes)) resp = logged_row_error(x->j, b, (int)k);
      if (resp >= 2) {
        if (d->policy) {
          if (record) add_event(x->j, resp == 2 ? 2 : 3, b, (int)k, 0, 1);
          if (x->first_row_fault_bag < 0) x->first_row_fault_bag = b;
          exact = 0;
          continue;
        }
        zero = 1;
        if (record) add_event(x->j, resp == 2 ? 2 : 3, b, (int)k, 1, 0);
      } else {
        mem_read(ra, d->row_bytes, row);
      }
    }
    if (zero) res->zeros++;
    for (e = 0; e < d->dim; e++) {
      uint32_t v = zero ? 0 : elem_of(d, row, e);
      if (x->pool == POOL_WSUM && !zero) v = emb_f32_mul(w, v);
      if (i == 0) res->acc[e] = v;
      else if (x->pool == POOL_MAX) res->acc[e] = emb_f32_max(res->acc[e], v);
      else res->acc[e] = emb_f32_add(res->acc[e], v);
    }
  }
  if (x->pool == POOL_MEAN && res->n > 0) {
    uint32_t r = emb_recip_u32((uint32_t)res->n);
    for (e = 0; e < d->dim; e++) res->acc[e] = emb_f32_mul(res->acc[e], r);
  }
  return exact;
}

static void bag_bytes_of(jobctx_t *x, const bagres_t *res, uint8_t *out)
{
  int e;
  for (e = 0; e < x->d->dim; e++) {
    uint32_t v = res->acc[e];
    if (x->ofmt == 0) {
      out[4 * e] = (uint8_t)v;
      out[4 * e + 1] = (uint8_t)(v >> 8);
      out[4 * e + 2] = (uint8_t)(v >> 16);
      out[4 * e + 3] = (uint8_t)(v >> 24);
    } else {
      uint16_t h = x->ofmt == 1 ? emb_f32_to_f16(v) : emb_f32_to_bf16(v);
      out[2 * e] = (uint8_t)h;
      out[2 * e + 1] = (uint8_t)(h >> 8);
    }
  }
}

static void report_diff(job_t *j, int b, const uint8_t *want, const uint8_t *got, int bytes, int osize,
                        const char *where)
{
  int e;
  for (e = 0; e < bytes / osize; e++) {
    if (memcmp(want + e * osize, got + e * osize, osize)) {
      uint32_t w = 0, g = 0;
      memcpy(&w, want + e * osize, osize);
      memcpy(&g, got + e * osize, osize);
      failf("ring %d cmd %d bag %d (%s): element %d expected 0x%0*x, seen 0x%0*x", j->ring, j->k, b,
            where, e, osize * 2, w, osize * 2, g);
      return;
    }
  }
}

static int all_zero(const uint8_t *p, int n)
{
  int i;
  for (i = 0; i < n; i++)
    if (p[i]) return 0;
  return 1;
}

/* Check one output bag against its exact value or its closed form */
static void check_bag(jobctx_t *x, int b, int status, const uint8_t *got, int got_bytes, int flags,
                      int have_flags, const char *where)
{
  static bagres_t res;
  static uint8_t want[MAX_DIM * 4];
  job_t *j = x->j;
  int exact_ok;
  int closed_flag = status == ST_ABORTED ? 0x40 : 0x20;
  /* the test checks these bags itself */
  if (j->own_check) return;
  if (j->fwd_any && bwd_fwd_any_ok(x, b, got, got_bytes)) return;
  exact_ok = bag_compute(x, b, &res, 0);
  if (got_bytes != x->bag_bytes) {
    failf("ring %d cmd %d bag %d (%s): %d bytes, expected %d", j->ring, j->k, b, where, got_bytes,
          x->bag_bytes);
    return;
  }
  bag_bytes_of(x, &res, want);
  if (b >= x->bad_bag) exact_ok = 0;
  if (exact_ok && !memcmp(want, got, x->bag_bytes)) {
    if (have_flags) {
      int want_flags = (res.n == 0 ? 0x10 : 0) | (res.zeros ? 0x20 : 0);
      if ((flags & 0x70) != want_flags && !(status != ST_OK && status != ST_WRITE_ERROR &&
                                             all_zero(got, got_bytes) && (flags & closed_flag)))
        failf("ring %d cmd %d bag %d (%s): flags 0x%02x, expected 0x%02x", j->ring, j->k, b, where,
              flags & 0x70, want_flags);
    }
    return;
  }
  if (status != ST_OK && status != ST_WRITE_ERROR && all_zero(got, got_bytes)) {
    if (have_flags && !(flags & closed_flag))
      failf("ring %d cmd %d bag %d (%s): closed bag without its %s flag (flags 0x%02x)", j->ring,
            j->k, b, where, status == ST_ABORTED ? "aborted" : "error", flags);
    return;
  }
  if (!exact_ok) {
    failf("ring %d cmd %d bag %d (%s): status %s, bag must be closed (zeros)", j->ring, j->k, b,
          where, status_name[status]);
    return;
  }
  report_diff(j, b, want, got, x->bag_bytes, x->osize, where);
}

static void check_stream(jobctx_t *x)
{
  job_t *j = x->j;
  int b;
  if (j->bags == 0) {
    if (j->first_seq != 0) failf("ring %d cmd %d: no bags but sequence %u", j->ring, j->k, j->first_seq);
    return;
  }
  if ((long long)j->first_seq + j->bags > sbag_count) {
    j->stream_deferred = 1;
    return;
  }
  j->stream_deferred = 0;
  for (b = 0; b < j->bags; b++) {
    sbag_t *s = &sbags[j->first_seq + b];
    if (s->used) failf("stream bag %u claimed by two jobs", j->first_seq + b);
    s->used = 1;
    if (s->tid != j->ring || (s->tuser & 15) != j->tag) {
      failf("ring %d cmd %d bag %d: stream bag %u carries TID %d tag %d, record says ring %d tag %d",
            j->ring, j->k, b, j->first_seq + b, s->tid, s->tuser & 15, j->ring, j->tag);
      continue;
    }
    check_bag(x, b, j->status, s->data, s->bytes, s->tuser, 1, "stream");
  }
}

static void check_memory(jobctx_t *x)
{
  job_t *j = x->j;
  static uint8_t got[MAX_DIM * 4];
  int b, i;
  for (b = 0; b < x->nb; b++) {
    uint64_t a = x->out + (uint64_t)b * x->ostride;
    int written_ok = 1;
    if (x->write_err[b]) continue;
    mem_read(a, x->bag_bytes, got);
    if (b < j->bags) {
      check_bag(x, b, j->status, got, x->bag_bytes, 0, 0, "memory");
    } else {
      for (i = 0; i < x->bag_bytes; i++)
        if (got[i] != gen_byte(a + i)) written_ok = 0;
      if (!written_ok) failf("ring %d cmd %d bag %d: written although the job output %d bags", j->ring, j->k, b, j->bags);
    }
    for (i = x->bag_bytes; i < (int)x->ostride && i < x->bag_bytes + 64; i++) {
      if (mem_rd8(a + i) != gen_byte(a + i)) {
        failf("ring %d cmd %d bag %d: byte %d past the bag was written", j->ring, j->k, b, i);
        break;
      }
    }
  }
}

static void check_job(job_t *j)
{
  jobctx_t x;
  const uint8_t *c = j->cmd;
  int op = c[0], flags = c[1], table = c[2], mode = c[3];
  int allowed = 0, b;
  desc_t d;
  if (op == 2 && j->bwd) {
    bwd_check_job(j);
    return;
  }
  memset(&x, 0, sizeof(x));
  x.j = j;
  j->nev = 0;
  j->need_fault_code = 0;
  j->fault_seen = 0;
  if (j->cpl_write_error) add_event(j, 6, j->k, 0, 1, 0);
  x.isize = (flags & 2) ? 8 : 4;
  x.wflag = (flags >> 2) & 1;
  x.mem = (flags >> 3) & 1;
  x.pool = mode & 3;
  x.ofmt = (mode >> 2) & 3;
  x.nb = (int)cmd_get(c, 0x04, 4);
  x.offs = cmd_get(c, 0x08, 8);
  x.idx = cmd_get(c, 0x10, 8);
  x.wgt = cmd_get(c, 0x18, 8);
  x.out = cmd_get(c, 0x20, 8);
  x.ostride = cmd_get(c, 0x28, 4);
  x.osize = x.ofmt == 0 ? 4 : 2;
  x.bad_bag = 0x7FFFFFFF;
  x.first_index_fault_bag = -1;
  x.first_row_fault_bag = -1;

  if (j->late_check && !final_phase) {
    j->stream_deferred = 1;
    return;
  }
  if (j->epoch >= epoch_count) {
    failf("ring %d cmd %d: epoch %d in the record, only %d commits were made", j->ring, j->k,
          j->epoch, epoch_count - 1);
    return;
  }
  if (table < num_tables) d = epochs[j->epoch][table];
  else memset(&d, 0, sizeof(d));
  x.d = &d;
  x.bag_bytes = d.dim * x.osize;

  /* dispatch checks */
  if (op == 0) allowed = 1 << ST_OK;
  else if (op != 1) allowed = 1 << ST_UNSUPPORTED;
  else if (table >= num_tables || !d.valid) allowed = 1 << ST_BAD_TABLE;
  else if (x.offs % x.isize || x.idx % x.isize || (x.pool == POOL_WSUM && x.wgt % 4) ||
           (x.mem && (x.out % 64 || x.ostride % 64 || x.ostride < (uint64_t)x.bag_bytes)) ||
           (x.pool == POOL_WSUM && !x.wflag) || x.ofmt == 3)
    allowed = 1 << ST_BAD_COMMAND;
  if (allowed) {
    if (rings[j->ring]->abort_ok) allowed |= 1 << ST_ABORTED;
    if (!((allowed >> j->status) & 1))
      failf("ring %d cmd %d: status %s, expected %s", j->ring, j->k, status_name[j->status % 10],
            status_name[__builtin_ctz(allowed)]);
    if (j->bags != 0) failf("ring %d cmd %d: %d bags output by a command that has none", j->ring, j->k, j->bags);
    return;
  }

  /* offsets and control reads */
  x.o = (uint64_t *)calloc((size_t)x.nb + 1, sizeof(uint64_t));
  for (b = 0; b <= x.nb; b++) {
    x.o[b] = mem_le(x.offs + (uint64_t)b * x.isize, x.isize);
    if (x.isize == 4 && (x.o[b] & 0x80000000ull)) x.o[b] |= 0xFFFFFFFF00000000ull;
    if (x.o[b] >= 0x100000000ull || (b > 0 && x.o[b] < x.o[b - 1])) {
      if (x.bad_bag == 0x7FFFFFFF) x.bad_bag = b > 0 ? b - 1 : 0;
    }
  }
  if (x.bad_bag != 0x7FFFFFFF) {
    allowed |= 1 << ST_BAD_OFFSETS;
    add_event(j, 8, 0, 0, 0, 1);
  }
  {
    uint64_t lo = x.o[0], hi = x.o[x.bad_bag == 0x7FFFFFFF ? x.nb : x.bad_bag];
    int r1 = rule_resp(x.offs, x.offs + (uint64_t)(x.nb + 1) * x.isize, 0);
    int r2 = hi > lo ? rule_resp(x.idx + lo * x.isize, x.idx + hi * x.isize, 0) : 0;
    int r3 = (x.pool == POOL_WSUM && hi > lo) ? rule_resp(x.wgt + lo * 4, x.wgt + hi * 4, 0) : 0;
    int r = r1 >= 2 ? r1 : r2 >= 2 ? r2 : r3;
    if (r >= 2) {
      x.ctrl_code = r == 2 ? 4 : 5;
      allowed |= 1 << ST_CTRL_ERROR;
      add_event(j, x.ctrl_code, 0, 0, 0, 1);
    }
  }

  /* bag pass for events and zero rows */
  {
    static bagres_t res;
    int nbags = x.bad_bag < x.nb ? x.bad_bag : x.nb;
    for (b = 0; b < nbags; b++) {
      bag_compute(&x, b, &res, 1);
      x.zero_total += res.zeros;
    }
  }
  if (x.first_index_fault_bag >= 0) allowed |= 1 << ST_INDEX_FAULT;
  if (x.first_row_fault_bag >= 0) allowed |= 1 << ST_ROW_FAULT;
  x.write_err = (uint8_t *)calloc((size_t)x.nb + 1, 1);
  if (x.mem) {
    for (b = 0; b < x.nb; b++) {
      uint64_t a = x.out + (uint64_t)b * x.ostride;
      if (rule_resp(a, a + (uint64_t)x.bag_bytes, 1) >= 2) {
        x.write_err[b] = 1;
        x.write_errs++;
      }
    }
    if (x.write_errs) allowed |= 1 << ST_WRITE_ERROR;
  }
  if (!(allowed & ~(1 << ST_WRITE_ERROR))) allowed |= 1 << ST_OK;
  if (allowed & (1 << ST_WRITE_ERROR)) allowed &= ~(1 << ST_OK);
  if (rings[j->ring]->abort_ok) allowed |= 1 << ST_ABORTED;

  /* record fields against the expectation */
  if (j->status > 9 || !((allowed >> j->status) & 1)) {
    failf("ring %d cmd %d: status %d (%s), allowed mask 0x%x", j->ring, j->k, j->status,
          j->status <= 9 ? status_name[j->status] : "?", allowed);
  }
  /* every bag that was output and whose write failed logs one record */
  if (x.mem) {
    for (b = 0; b < x.nb && b < j->bags; b++)
      if (x.write_err[b]) add_event(j, 6, b, 0, 1, 1);
    if (x.write_errs && j->bags > 0 && j->status == ST_WRITE_ERROR) j->need_fault_code = 6;
  }
  if (j->status == ST_OK || j->status == ST_WRITE_ERROR) {
    if (j->bags != x.nb) failf("ring %d cmd %d: %d bags output, expected %d", j->ring, j->k, j->bags, x.nb);
    if (j->zrows != x.zero_total)
      failf("ring %d cmd %d: %d zero rows in the record, expected %d", j->ring, j->k, j->zrows, x.zero_total);
  } else {
    int i;
    if (j->bags > x.nb) failf("ring %d cmd %d: %d bags output, the job has %d", j->ring, j->k, j->bags, x.nb);
    if (j->zrows > x.zero_total)
      failf("ring %d cmd %d: %d zero rows, at most %d", j->ring, j->k, j->zrows, x.zero_total);
    if (j->status == ST_INDEX_FAULT && allowed == ((1 << ST_INDEX_FAULT) | (rings[j->ring]->abort_ok << ST_ABORTED)) &&
        j->bags < x.first_index_fault_bag + 1)
      failf("ring %d cmd %d: INDEX_FAULT in bag %d, but only %d bags output", j->ring, j->k,
            x.first_index_fault_bag, j->bags);
    if (j->status == ST_ROW_FAULT && j->bags < x.first_row_fault_bag + 1)
      failf("ring %d cmd %d: ROW_FAULT from bag %d, but only %d bags output", j->ring, j->k,
            x.first_row_fault_bag, j->bags);
    for (i = 0; i < j->nev; i++)
      if (j->ev[i].code != 6) j->ev[i].must = 0;
    if (j->status == ST_INDEX_FAULT) j->need_fault_code = 1;
    if (j->status == ST_ROW_FAULT) j->need_fault_code = 2;
    if (j->status == ST_CTRL_ERROR) j->need_fault_code = x.ctrl_code;
    if (j->status == ST_BAD_OFFSETS) j->need_fault_code = 8;
  }
  if (x.mem) {
    if (j->first_seq != 0) failf("ring %d cmd %d: memory job with sequence %u", j->ring, j->k, j->first_seq);
    check_memory(&x);
  } else {
    check_stream(&x);
  }
  free(x.o);
  free(x.write_err);
}

/* COVERAGE SAMPLES */
enum {
  COV_OP, COV_STATUS, COV_FMT, COV_DIM, COV_POOL, COV_OFMT, COV_IDX64, COV_WFLAG, COV_STRIDE,
  COV_SCALE, COV_POLICY, COV_OPT, COV_MEM, COV_ROW_BYTES, COV_VALID, COV_FIELDS
};

static int (*cov_jobs)[COV_FIELDS];
static int cov_job_count, cov_job_cap;

static void cov_job_add(const job_t *j)
{
  int *f, table = j->cmd[2];
  desc_t d;
  memset(&d, 0, sizeof(d));
  if (j->epoch >= 0 && j->epoch < epoch_count && table < num_tables) d = epochs[j->epoch][table];
  if (cov_job_count == cov_job_cap) {
    cov_job_cap = cov_job_cap ? 2 * cov_job_cap : 256;
    cov_jobs = (int (*)[COV_FIELDS])realloc(cov_jobs, sizeof(*cov_jobs) * cov_job_cap);
  }
  f = cov_jobs[cov_job_count++];
  f[COV_OP] = j->cmd[0];
  f[COV_STATUS] = j->status;
  f[COV_FMT] = d.fmt;
  f[COV_DIM] = d.dim;
  f[COV_POOL] = j->cmd[3] & 3;
  f[COV_OFMT] = (j->cmd[3] >> 2) & 3;
  f[COV_IDX64] = (j->cmd[1] >> 1) & 1;
  f[COV_WFLAG] = (j->cmd[1] >> 2) & 1;
  f[COV_STRIDE] = d.stride;
  f[COV_SCALE] = d.scale;
  f[COV_POLICY] = d.policy;
  f[COV_OPT] = (j->cmd[3] >> 4) & 1;
  f[COV_MEM] = (j->cmd[1] >> 3) & 1;
  f[COV_ROW_BYTES] = d.row_bytes;
  f[COV_VALID] = d.valid;
}

int emb_cov_jobs(void) { return cov_job_count; }

int emb_cov_job_field(int i, int field)
{
  if (i < 0 || i >= cov_job_count || field < 0 || field >= COV_FIELDS) return -1;
  return cov_jobs[i][field];
}

/* Policy of a table as last committed, -1 outside the build */
int emb_cov_table_policy(int table)
{
  if (table < 0 || table >= num_tables || epoch_count == 0) return -1;
  return epochs[epoch_count - 1][table].policy;
}

/* Deferred stream checks keep only what check_job needs */
static void recheck_job(job_t *j) { check_job(j); }

static int record_write_failed;

static void process_record(int ring, const uint8_t *rec)
{
  ring_t *r = rings[ring];
  int k = (int)cmd_get(rec, 0x18, 2);
  job_t *j = r->jobs[k];
  int size = ring_size(ring);
  if (k != r->cpl_next) failf("ring %d: completion record for command %d, expected %d", ring, k, r->cpl_next);
  r->cpl_next = (k + 1) & 0xFFFF;
  if (!j || j->state != 1) {
    failf("ring %d: completion record for command %d that was not submitted", ring, k);
    return;
  }
  j->state = 2;
  j->cpl_write_error = record_write_failed;
  j->status = rec[0];
  j->tag = rec[2];
  j->epoch = (int)cmd_get(rec, 0x08, 4);
  j->bags = (int)cmd_get(rec, 0x0C, 4);
  j->zrows = (int)cmd_get(rec, 0x10, 4);
  j->first_seq = (uint32_t)cmd_get(rec, 0x14, 4);
  j->slot = rec[0x1B];
  if (rec[1] != ring) failf("ring %d cmd %d: record names ring %d", ring, k, rec[1]);
  if (j->tag > 15) failf("ring %d cmd %d: tag %d", ring, k, j->tag);
  if (((rec[3] >> 7) & 1) != ((k >> size) & 1)) failf("ring %d cmd %d: phase bit wrong", ring, k);
  if ((rec[3] & 1) != (j->zrows > 0)) failf("ring %d cmd %d: zero-row flag %d with %d zero rows", ring, k, rec[3] & 1, j->zrows);
  if ((uint32_t)cmd_get(rec, 0x04, 4) != j->cookie) failf("ring %d cmd %d: cookie 0x%08x, expected 0x%08x", ring, k, (uint32_t)cmd_get(rec, 4, 4), j->cookie);
  if (rec[0x1A] != j->cmd[2] && j->cmd[0] == 1) failf("ring %d cmd %d: table %d in the record, command has %d", ring, k, rec[0x1A], j->cmd[2]);
  if (rec[0x1B] > 3) failf("ring %d cmd %d: version slot %d", ring, k, rec[0x1B]);
  if (cmd_get(rec, 0x1C, 4) != 0) failf("ring %d cmd %d: reserved word not zero", ring, k);
  check_job(j);
  cov_job_add(j);
}

/* MEMORY BEATS */
static uint64_t count_lo, count_hi;
static long long count_beats;

void emb_count_range(long long lo, long long hi)
{
  count_lo = (uint64_t)lo;
  count_hi = (uint64_t)hi;
}

long long emb_count_beats(void) { return count_beats; }

int emb_mem_rd_beat(int port, long long addr, svBitVecVal *data)
{
  uint64_t a = (uint64_t)addr & ~(uint64_t)(beat_bytes - 1);
  uint8_t buf[64];
  int i;
  (void)port;
  int resp, o;
  if (a >= count_lo && a < count_hi) count_beats++;
  mem_read(a, beat_bytes, buf);
  resp = rule_resp(a, a + beat_bytes, 0);
  for (o = 0; o < once_count; o++) {
    once_t *r = &once_rules[o];
    if (r->left > 0 && r->lo < a + beat_bytes && r->hi > a) {
      r->left--;
      resp = r->resp;
      /* the failed beat carries inverted data, so a row that ignores the error shows it */
      for (i = 0; i < beat_bytes; i++) buf[i] = (uint8_t)~buf[i];
      break;
    }
  }
  for (i = 0; i < 16; i++) data[i] = 0;
  for (i = 0; i < beat_bytes; i++) data[i / 4] |= (svBitVecVal)buf[i] << ((i % 4) * 8);
  return resp;
}

int emb_mem_wr_beat(int port, long long addr, const svBitVecVal *data, const svBitVecVal *strb)
{
  uint64_t a = (uint64_t)addr & ~(uint64_t)(beat_bytes - 1);
  uint64_t s = ((uint64_t)strb[1] << 32) | strb[0];
  int resp = rule_resp(a, a + beat_bytes, 1), i, r;
  (void)port;
  if (a >= wcount_lo && a < wcount_hi) wcount_beats++;
  if (resp < 2)
    for (i = 0; i < beat_bytes; i++)
      if ((s >> i) & 1) mem_wr8(a + i, (uint8_t)(data[i / 4] >> ((i % 4) * 8)));

  /* Completion records are taken from the beat, because a failed write leaves memory as it was.
     Where the completion rings of two rings overlap, a record goes to the ring that it names. */
  record_write_failed = resp >= 2;
  for (r = 0; r < num_rings; r++) {
    ring_t *rg = rings[r];
    uint64_t lo = rg->cpl_base, hi = lo + (32ull << ring_size(r));
    int c;
    if (a + beat_bytes <= lo || a >= hi) continue;
    for (c = 0; c < beat_bytes; c += 32) {
      uint64_t ra = a + c;
      uint8_t rec[32];
      if (ra < lo || ra >= hi) continue;
      if (((s >> c) & 0xFFFFFFFFull) != 0xFFFFFFFFull) {
        if ((s >> c) & 0xFFFFFFFFull) failf("partial completion record write at 0x%llx", (long long)ra);
        continue;
      }
      for (i = 0; i < 32; i++) rec[i] = (uint8_t)(data[(c + i) / 4] >> (((c + i) % 4) * 8));
      if (rec[1] != r && rec[1] < num_rings && ra >= rings[rec[1]]->cpl_base &&
          ra < rings[rec[1]]->cpl_base + (32ull << ring_size(rec[1])))
        continue;
      if ((int)cmd_get(rec, 0x18, 2) % (1 << ring_size(r)) != (int)((ra - lo) / 32))
        failf("ring %d: record of command %d written to slot %d", r, (int)cmd_get(rec, 0x18, 2),
              (int)((ra - lo) / 32));
      process_record(r, rec);
    }
  }
  record_write_failed = 0;
  return resp >= 2 ? resp : 0;
}

/* APB MIRROR */
void emb_apb_seen(int addr, int data, int strb, int slverr)
{
  uint32_t m = 0, v = (uint32_t)data;
  int i;
  if (slverr) return;
  for (i = 0; i < 4; i++)
    if ((strb >> i) & 1) m |= 0xFFu << (8 * i);
  addr &= 0xFFFF;
  if (addr >= 0x1000 && addr < 0x1000 + 0x20 * num_tables) {
    int t = (addr - 0x1000) / 0x20, w = ((addr - 0x1000) % 0x20) / 4;
    if (w < 6) {
      shadow[t].w[w] = (shadow[t].w[w] & ~m) | (v & m);
      shadow_dirty |= 1ull << t;
    }
  } else if (addr == 0x00C) {
    desc_t set[MAX_TABLES];
    int t;
    memcpy(set, epochs[epoch_count - 1], sizeof(set));
    for (t = 0; t < num_tables; t++)
      if ((shadow_dirty >> t) & 1) set[t] = decode_desc(&shadow[t]);
    shadow_dirty = 0;
    epoch_push(set);
  } else if (addr >= 0x100 && addr < 0x100 + 0x40 * num_rings) {
    int r = (addr - 0x100) / 0x40, o = (addr - 0x100) % 0x40;
    ring_t *rg = rings[r];
    switch (o) {
      case 0x00: rg->cmd_base = (rg->cmd_base & ~0xFFFFFFFFull) | ((((uint32_t)rg->cmd_base & ~m) | (v & m)) & ~63u); break;
      case 0x04: rg->cmd_base = (rg->cmd_base & 0xFFFFFFFFull) | ((uint64_t)(v & 0xFFFF) << 32); break;
      case 0x08: rg->cpl_base = (rg->cpl_base & ~0xFFFFFFFFull) | ((((uint32_t)rg->cpl_base & ~m) | (v & m)) & ~31u); break;
      case 0x0C: rg->cpl_base = (rg->cpl_base & 0xFFFFFFFFull) | ((uint64_t)(v & 0xFFFF) << 32); break;
      case 0x10: rg->size = (int)(v & 15); break;
      case 0x18:
        rg->cpl_next = (int)(v & 0xFFFF);
        rg->sub_next = (int)(v & 0xFFFF);
        break;
      default: break;
    }
  }
}

/* ERROR LOG */
typedef struct {
  uint32_t d[4];
} errrec_t;

static errrec_t *recs;
static int rec_count, rec_cap;

void emb_errrec(int d0, int d1, int d2, int d3)
{
  if (rec_count == rec_cap) {
    rec_cap = rec_cap ? 2 * rec_cap : 256;
    recs = (errrec_t *)realloc(recs, sizeof(errrec_t) * rec_cap);
  }
  recs[rec_count].d[0] = (uint32_t)d0;
  recs[rec_count].d[1] = (uint32_t)d1;
  recs[rec_count].d[2] = (uint32_t)d2;
  recs[rec_count].d[3] = (uint32_t)d3;
  rec_count++;
}

/* Row read error logged for one index position of a job, 0 when none */
static int logged_row_error(const job_t *j, int bag, int pos)
{
  int i;
  for (i = 0; i < rec_count; i++) {
    int code = recs[i].d[0] & 0xFF;
    if ((code == 2 || code == 3) && recs[i].d[1] == j->cookie && (int)recs[i].d[2] == bag &&
        (int)recs[i].d[3] == pos)
      return code;
  }
  return 0;
}

/* Records that ERR_OVF counted as dropped, each excusing one missing record */
static int errlog_dropped;

void emb_errlog_dropped(int count) { errlog_dropped += count; }

static void match_records(void)
{
  int i, r, k;
  for (i = 0; i < rec_count; i++) {
    uint32_t d0 = recs[i].d[0];
    int code = d0 & 0xFF, tag = (d0 >> 8) & 15, ring = (d0 >> 12) & 15, table = (d0 >> 16) & 0xFF;
    int fault = (d0 >> 24) & 1, e, found = 0;
    job_t *j;
    if (code == 7) {
      for (e = 0; e < expect_count; e++) {
        if (!expects[e].matched && expects[e].code == 7 && expects[e].ring == ring &&
            expects[e].data2 == (int)recs[i].d[2]) {
          expects[e].matched = 1;
          found = 1;
          break;
        }
      }
      if (!found) failf("unexpected command fetch error record ring %d command %u", ring, recs[i].d[2]);
      continue;
    }
    r = (recs[i].d[1] >> 16) & 15;
    k = recs[i].d[1] & 0xFFFF;
    j = (r < num_rings && ring < num_rings) ? rings[r]->jobs[k] : NULL;
    if (!j || j->cookie != recs[i].d[1]) {
      failf("error record %08x %08x %08x %08x names no job", d0, recs[i].d[1], recs[i].d[2], recs[i].d[3]);
      continue;
    }
    if (j->state != 2) {
      failf("error record for ring %d cmd %d, which never completed", r, k);
      continue;
    }
    if (ring != j->ring || tag != j->tag || (j->cmd[0] != 0 && table != j->cmd[2]))
      failf("error record for ring %d cmd %d: ring %d tag %d table %d, job has ring %d tag %d table %d", r, k,
            ring, tag, table, j->ring, j->tag, j->cmd[2]);
    for (e = 0; e < j->nev; e++) {
      event_t *ev = &j->ev[e];
      int exact = code == 1 || code == 2 || code == 3 || code == 6;
      if (ev->matched || ev->code != code) continue;
      if (exact && ((ev->bag >= 0 && ev->bag != (int)recs[i].d[2]) ||
                    (code != 6 && ev->pos != (int)recs[i].d[3]) ||
                    (code == 6 && j->cmd[0] == 1 && recs[i].d[3] != 0)))
        continue;
      if (fault && !ev->fault) continue;
      ev->matched = 1;
      found = 1;
      if (fault) {
        int want = j->need_fault_code;
        if (want == code || (want == 2 && code == 3)) j->fault_seen = 1;
      }
      break;
    }
    if (!found)
      failf("unexpected error record for ring %d cmd %d: code %d fault %d bag %u pos %u", r, k, code,
            fault, recs[i].d[2], recs[i].d[3]);
  }
  for (r = 0; r < num_rings; r++) {
    for (k = 0; k < 65536; k++) {
      job_t *j = rings[r]->jobs[k];
      int e;
      if (!j || j->state != 2) continue;
      for (e = 0; e < j->nev; e++)
        if (j->ev[e].must && !j->ev[e].matched && errlog_dropped > 0)
          errlog_dropped--;
        else if (j->ev[e].must && !j->ev[e].matched)
          failf("ring %d cmd %d: missing error record code %d bag %d pos %d", r, k, j->ev[e].code,
                j->ev[e].bag, j->ev[e].pos);
      if (j->need_fault_code && !j->fault_seen)
        failf("ring %d cmd %d: status %s without an error record with the fault bit", r, k,
              status_name[j->status]);
    }
  }
  for (i = 0; i < expect_count; i++)
    if (!expects[i].matched) failf("missing error record code %d ring %d", expects[i].code, expects[i].ring);
  if (errlog_dropped != 0)
    failf("ERR_OVF counted %d more dropped records than were missing from the log", errlog_dropped);
  errlog_dropped = 0;
  rec_count = 0;
  expect_count = 0;
}

/* RESULTS */
int emb_jobs_pending(void)
{
  int r, n = 0;
  for (r = 0; r < num_rings; r++) n += (rings[r]->sub_next - rings[r]->cpl_next) & 0xFFFF;
  return n;
}

static int jobs_done_count;

int emb_jobs_done(void)
{
  int r, k, n = 0;
  for (r = 0; r < num_rings; r++)
    for (k = 0; k < 65536; k++)
      if (rings[r]->jobs[k] && rings[r]->jobs[k]->state == 2) n++;
  jobs_done_count = n;
  return n;
}

int emb_final_check(void)
{
  int r, k, i;
  final_phase = 1;
  for (r = 0; r < num_rings; r++)
    for (k = 0; k < 65536; k++) {
      job_t *j = rings[r]->jobs[k];
      if (j && j->state == 2 && j->stream_deferred) {
        recheck_job(j);
        if (j->stream_deferred) failf("ring %d cmd %d: its stream bags never arrived", r, k);
      }
    }
  bwd_final_check();
  match_records();
  for (i = 0; i < sbag_count; i++)
    if (!sbags[i].used) {
      failf("stream bag %d (TID %d tag %d) belongs to no completed job", i, sbags[i].tid, sbags[i].tuser & 15);
      break;
    }
  if (sbag_open) failf("stream ended inside a bag");
  return fail_count;
}

/* RESET AND INIT */
static void state_clear(void)
{
  int r, k;
  desc_t set[MAX_TABLES];
  for (r = 0; r < MAX_RINGS; r++) {
    if (!rings[r]) rings[r] = (ring_t *)calloc(1, sizeof(ring_t));
    for (k = 0; k < 65536; k++) {
      if (rings[r]->jobs[k]) {
        free(rings[r]->jobs[k]->ev);
        free(rings[r]->jobs[k]);
        rings[r]->jobs[k] = NULL;
      }
    }
    memset(rings[r], 0, sizeof(ring_t));
  }
  for (k = 0; k < epoch_count; k++) free(epochs[k]);
  epoch_count = 0;
  memset(set, 0, sizeof(set));
  epoch_push(set);
  memset(shadow, 0, sizeof(shadow));
  shadow_dirty = 0;
  for (k = 0; k < sbag_count; k++) free(sbags[k].data);
  sbag_count = 0;
  sbag_open = 0;
  rec_count = 0;
  expect_count = 0;
  burst_count = 0;
  watch_from = -1;
  bwd_clear();
  once_count = 0;
  reset_gen++;
}

void emb_model_reset(void)
{
  match_records();
  state_clear();
}

void emb_model_init(int small, int seed)
{
  build_small = small;
  num_ports = small ? 1 : 4;
  beat_bytes = small ? 32 : 64;
  num_tables = small ? 16 : 64;
  num_rings = small ? 4 : 8;
  rng_job = splitmix(0x1234567ull + (uint64_t)seed);
  rng_tb = splitmix(0x7654321ull + (uint64_t)seed * 3);
  mem_seed = splitmix((uint64_t)seed);
  emb_js_clear();
  state_clear();
}

/* BACKWARD EXPECTED MEMORY */
typedef struct {
  uint64_t addr;
  int nbytes, pad, table;
  uint8_t *cur;
  uint8_t **ver;
  int nver, ver_cap;
  struct bwd_job *last_job;
  int last_touch;
  int unknown;
} bent_t;

typedef struct {
  bent_t *row, *state;
  int v_before, s_before, v_count;
  int in_open; /* its last update is in the segment open at an index fault */
} btouch_t;

typedef struct {
  int64_t row;
  int bag, pos;
  uint32_t *g;
} bupd_t;

struct bwd_job {
  job_t *j;
  desc_t d;
  int table, isize, pool, opt, nb, wflag, lean;
  uint64_t offs, idx, wgt, grad, gstride, state;
  uint32_t lr, eps;
  int reject;
  int stop_code, ctrl_code, row_fault, write_err, oor, zero_upd, segments, updates;
  int flushing_open;
  btouch_t *t;
  int nt, tcap;
};

typedef struct bwd_job bjob_t;

static bent_t **bents;
static uint64_t bent_cap, bent_used;
static int bwd_pending[MAX_TABLES];
static int bwd_close_on_full = 0;

typedef struct {
  uint64_t table_base, state_base;
} bstate_t;

static bstate_t bstates[256];
static int bstate_count;

static bent_t *bent_find(uint64_t addr, int create, int nbytes, int pad, int table)
{
  uint64_t i;
  bent_t *e;
  if (bent_cap == 0 || (create && 2 * (bent_used + 1) > bent_cap)) {
    uint64_t old_cap = bent_cap, k;
    bent_t **old = bents;
    bent_cap = bent_cap ? 2 * bent_cap : 4096;
    bents = (bent_t **)calloc(bent_cap, sizeof(bent_t *));
    for (k = 0; k < old_cap; k++) {
      if (old[k]) {
        uint64_t m = splitmix(old[k]->addr) & (bent_cap - 1);
        while (bents[m]) m = (m + 1) & (bent_cap - 1);
        bents[m] = old[k];
      }
    }
    free(old);
  }
  i = splitmix(addr) & (bent_cap - 1);
  while (bents[i]) {
    if (bents[i]->addr == addr) return bents[i];
    i = (i + 1) & (bent_cap - 1);
  }
  if (!create) return NULL;
  e = (bent_t *)calloc(1, sizeof(bent_t));
  e->addr = addr;
  e->nbytes = nbytes;
  e->pad = pad;
  e->table = table;
  e->cur = (uint8_t *)malloc((size_t)(nbytes + pad));
  mem_read(addr, nbytes + pad, e->cur);
  e->ver_cap = 4;
  e->ver = (uint8_t **)malloc(sizeof(uint8_t *) * e->ver_cap);
  e->ver[0] = (uint8_t *)malloc((size_t)nbytes);
  memcpy(e->ver[0], e->cur, (size_t)nbytes);
  e->nver = 1;
  bents[i] = e;
  bent_used++;
  return e;
}

static void bent_push(bent_t *e)
{
  if (e->nver == e->ver_cap) {
    e->ver_cap *= 2;
    e->ver = (uint8_t **)realloc(e->ver, sizeof(uint8_t *) * e->ver_cap);
  }
  e->ver[e->nver] = (uint8_t *)malloc((size_t)e->nbytes);
  memcpy(e->ver[e->nver], e->cur, (size_t)e->nbytes);
  e->nver++;
}

static void bwd_clear(void)
{
  uint64_t i;
  int v;
  for (i = 0; i < bent_cap; i++) {
    bent_t *e = bents[i];
    if (!e) continue;
    for (v = 0; v < e->nver; v++) free(e->ver[v]);
    free(e->ver);
    free(e->cur);
    free(e);
    bents[i] = NULL;
  }
  bent_used = 0;
  memset(bwd_pending, 0, sizeof(bwd_pending));
}

/* State words of a table live in their own region, one FP32 word per row */
static uint64_t bwd_state_for(const desc_t *d)
{
  int i;
  uint64_t base, bytes = (uint64_t)d->rows * 4 + 4096;
  for (i = 0; i < bstate_count; i++)
    if (bstates[i].table_base == d->base) return bstates[i].state_base;
  base = (uint64_t)emb_alloc((long long)bytes, 4096);
  region_add(base, bytes, REG_STATE);
  if (bstate_count < 256) {
    bstates[bstate_count].table_base = d->base;
    bstates[bstate_count].state_base = base;
    bstate_count++;
  }
  return base;
}

long long emb_bwd_state_addr(int table, long long row)
{
  desc_t d = epochs[epoch_count - 1][table];
  return (long long)(bwd_state_for(&d) + 4 * (uint64_t)row);
}

void emb_wcount_range(long long lo, long long hi)
{
  wcount_lo = (uint64_t)lo;
  wcount_hi = (uint64_t)hi;
}

long long emb_wcount_beats(void) { return wcount_beats; }

static int bwd_lanes(void) { return beat_bytes / 2; }

int emb_bwd_segcap(int dim)
{
  int lanes = bwd_lanes(), cap;
  if (dim < 4 || dim > 1024) return 0;
  cap = 16384 / (lanes * ((dim + lanes - 1) / lanes));
  return cap > 512 ? 512 : cap;
}

/* BACKWARD NUMERICS */
static uint32_t bwd_sumsq(const uint32_t *g, int dim)
{
  uint32_t lane[32], s = 0;
  int lanes = bwd_lanes(), c, l, w;
  for (c = 0; c * lanes < dim; c++) {
    for (l = 0; l < lanes; l++) {
      int e = c * lanes + l;
      lane[l] = e < dim ? emb_f32_mul(g[e], g[e]) : 0;
    }
    for (w = lanes; w > 1; w /= 2)
      for (l = 0; l < w / 2; l++) lane[l] = emb_f32_add(lane[2 * l], lane[2 * l + 1]);
    s = c == 0 ? lane[0] : emb_f32_add(s, lane[0]);
  }
  return s;
}

static void bwd_put_elem(const desc_t *d, uint8_t *row, int e, uint32_t v)
{
  if (d->fmt == FMT_FP32) {
    row[4 * e] = (uint8_t)v;
    row[4 * e + 1] = (uint8_t)(v >> 8);
    row[4 * e + 2] = (uint8_t)(v >> 16);
    row[4 * e + 3] = (uint8_t)(v >> 24);
  } else {
    uint16_t h = d->fmt == FMT_FP16 ? emb_f32_to_f16(v) : emb_f32_to_bf16(v);
    row[2 * e] = (uint8_t)h;
    row[2 * e + 1] = (uint8_t)(h >> 8);
  }
}

/* One row update with the combined gradient g */
static void bwd_step(const bjob_t *x, const uint32_t *g, uint8_t *row, uint8_t *state)
{
  const desc_t *d = &x->d;
  uint32_t neg_lr = x->lr ^ 0x80000000u, step;
  int e;
  if (x->opt) {
    uint32_t s = bwd_sumsq(g, d->dim);
    uint32_t st = (uint32_t)state[0] | ((uint32_t)state[1] << 8) | ((uint32_t)state[2] << 16) |
                  ((uint32_t)state[3] << 24);
    st = emb_f32_add(st, emb_f32_mul(s, emb_recip_u32((uint32_t)d->dim)));
    state[0] = (uint8_t)st;
    state[1] = (uint8_t)(st >> 8);
    state[2] = (uint8_t)(st >> 16);
    state[3] = (uint8_t)(st >> 24);
    step = emb_f32_mul(neg_lr, emb_rsqrt(emb_f32_add(st, x->eps)));
  } else {
    step = neg_lr;
  }
  for (e = 0; e < d->dim; e++)
    bwd_put_elem(d, row, e, emb_f32_add(elem_of(d, row, e), emb_f32_mul(step, g[e])));
}

/* BACKWARD PLAN */
static btouch_t *bwd_touch(bjob_t *x, bent_t *row, bent_t *state)
{
  btouch_t *t;
  if (row->last_job == x) return &x->t[row->last_touch];
  if (x->nt == x->tcap) {
    x->tcap = x->tcap ? 2 * x->tcap : 64;
    x->t = (btouch_t *)realloc(x->t, sizeof(btouch_t) * x->tcap);
  }
  t = &x->t[x->nt];
  t->row = row;
  t->state = state;
  t->v_before = row->nver - 1;
  t->s_before = state ? state->nver - 1 : 0;
  t->v_count = 0;
  t->in_open = 0;
  row->last_job = x;
  row->last_touch = x->nt++;
  return t;
}

static void bwd_apply(bjob_t *x, const bupd_t *u)
{
  const desc_t *d = &x->d;
  uint64_t ra = d->base + (uint64_t)u->row * (uint64_t)d->stride;
  uint64_t sa = x->state + 4 * (uint64_t)u->row;
  int pad = d->stride - d->row_bytes, rr, sr;
  static uint8_t row[4096], state[4];
  bent_t *re, *se = NULL;
  btouch_t *t;
  if (pad > 64) pad = 64;
  re = bent_find(ra, 1, d->row_bytes, pad, x->table);
  if (x->opt) se = bent_find(sa, 1, 4, 0, x->table);
  t = bwd_touch(x, re, se);
  t->v_count++;
  t->in_open = x->flushing_open;
  x->updates++;
  rr = rule_resp(ra, ra + (uint64_t)d->row_bytes, 0);
  sr = x->opt ? rule_resp(sa, sa + 4, 0) : 0;
  if (rr >= 2 || sr >= 2) {
    int code = rr >= 2 ? rr : sr;
    add_event(x->j, code == 2 ? 2 : 3, u->bag, u->pos, !d->policy, d->policy);
    if (d->policy) x->row_fault = 1;
    x->zero_upd++;
  } else {
    memcpy(row, re->cur, (size_t)d->row_bytes);
    if (se) memcpy(state, se->cur, 4);
    bwd_step(x, u->g, row, state);
    if (rule_resp(ra, ra + (uint64_t)d->row_bytes, 1) >= 2) {
      add_event(x->j, 6, -1, 0, 0, 1);
      x->write_err = 1;
      re->unknown = 1;
    } else {
      memcpy(re->cur, row, (size_t)d->row_bytes);
    }
    if (se) {
      if (rule_resp(sa, sa + 4, 1) >= 2) {
        add_event(x->j, 6, -1, 0, 0, 1);
        x->write_err = 1;
        se->unknown = 1;
      } else {
        memcpy(se->cur, state, 4);
      }
    }
  }
  if (!x->lean) {
    bent_push(re);
    if (se) bent_push(se);
  }
}

/* Open segment: rows in first-occurrence order, a small hash from row to slot */
typedef struct {
  bupd_t *u;
  int n, cap;
  int *slot;
  int hsize;
} bseg_t;

static void bseg_flush(bjob_t *x, bseg_t *s)
{
  int i;
  for (i = 0; i < s->n; i++) bwd_apply(x, &s->u[i]);
  if (s->n) x->segments++;
  s->n = 0;
  for (i = 0; i < s->hsize; i++) s->slot[i] = -1;
}

static void bseg_add(bjob_t *x, bseg_t *s, int64_t row, int bag, int pos, const uint32_t *c,
                     int cap)
{
  int dim = x->d.dim, e;
  uint64_t h = splitmix((uint64_t)row) & (uint64_t)(s->hsize - 1);
  bupd_t *u;
  while (s->slot[h] >= 0) {
    u = &s->u[s->slot[h]];
    if (u->row == row) {
      for (e = 0; e < dim; e++) u->g[e] = emb_f32_add(u->g[e], c[e]);
      return;
    }
    h = (h + 1) & (uint64_t)(s->hsize - 1);
  }
  if (!bwd_close_on_full && s->n == cap) {
    bseg_flush(x, s);
    bseg_add(x, s, row, bag, pos, c, cap);
    return;
  }
  u = &s->u[s->n];
  u->row = row;
  u->bag = bag;
  u->pos = pos;
  memcpy(u->g, c, sizeof(uint32_t) * (size_t)dim);
  s->slot[h] = s->n++;
  if (bwd_close_on_full && s->n == cap) bseg_flush(x, s);
}

static void bwd_plan(bjob_t *x)
{
  const desc_t *d = &x->d;
  int cap = emb_bwd_segcap(d->dim), b, i, e;
  uint64_t *o = (uint64_t *)calloc((size_t)x->nb + 1, sizeof(uint64_t));
  uint32_t *g = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)d->dim);
  uint32_t *c = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)d->dim);
  bseg_t seg;
  int nb_ok = x->nb;
  memset(&seg, 0, sizeof(seg));
  seg.cap = cap;
  seg.u = (bupd_t *)calloc((size_t)cap, sizeof(bupd_t));
  for (i = 0; i < cap; i++) seg.u[i].g = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)d->dim);
  seg.hsize = 1024;
  seg.slot = (int *)malloc(sizeof(int) * (size_t)seg.hsize);
  for (i = 0; i < seg.hsize; i++) seg.slot[i] = -1;

  /* offsets */
  for (b = 0; b <= x->nb; b++) {
    o[b] = mem_le(x->offs + (uint64_t)b * x->isize, x->isize);
    if (x->isize == 4 && (o[b] & 0x80000000ull)) o[b] |= 0xFFFFFFFF00000000ull;
    if (o[b] >= 0x100000000ull || (b > 0 && o[b] < o[b - 1])) {
      if (x->stop_code == 0) {
        x->stop_code = ST_BAD_OFFSETS;
        add_event(x->j, 8, 0, 0, 0, 1);
      }
      if (nb_ok == x->nb) nb_ok = b > 0 ? b - 1 : 0;
    }
  }
  if (rule_resp(x->offs, x->offs + (uint64_t)(x->nb + 1) * x->isize, 0) >= 2) {
    x->ctrl_code = rule_resp(x->offs, x->offs + (uint64_t)(x->nb + 1) * x->isize, 0) == 2 ? 4 : 5;
    nb_ok = 0;
  }

  /* bags in batch order */
  for (b = 0; b < nb_ok && !x->ctrl_code && x->stop_code != ST_INDEX_FAULT; b++) {
    uint64_t k, n = o[b + 1] - o[b], ga = x->grad + (uint64_t)b * x->gstride;
    uint32_t rb = emb_recip_u32((uint32_t)n);
    int r;
    if (n == 0) continue;
    r = rule_resp(ga, ga + 4 * (uint64_t)d->dim, 0);
    if (r < 2) r = rule_resp(x->idx + o[b] * x->isize, x->idx + o[b + 1] * x->isize, 0);
    if (r < 2 && x->pool == POOL_WSUM) r = rule_resp(x->wgt + o[b] * 4, x->wgt + o[b + 1] * 4, 0);
    if (r >= 2) {
      x->ctrl_code = r == 2 ? 4 : 5;
      break;
    }
    for (e = 0; e < d->dim; e++) g[e] = (uint32_t)mem_le(ga + 4 * (uint64_t)e, 4);
    for (k = o[b]; k < o[b + 1]; k++) {
      int64_t index;
      if (x->isize == 8) index = (int64_t)mem_le(x->idx + k * 8, 8);
      else index = (int32_t)mem_le(x->idx + k * 4, 4);
      if (index < 0 || (uint64_t)index >= d->rows) {
        if (d->policy) {
          add_event(x->j, 1, b, (int)k, 0, 1);
          x->stop_code = ST_INDEX_FAULT;
          break;
        }
        add_event(x->j, 1, b, (int)k, 1, 0);
        x->oor++;
        continue;
      }
      for (e = 0; e < d->dim; e++) {
        if (x->pool == POOL_WSUM) c[e] = emb_f32_mul((uint32_t)mem_le(x->wgt + k * 4, 4), g[e]);
        else if (x->pool == POOL_MEAN) c[e] = emb_f32_mul(g[e], rb);
        else c[e] = g[e];
      }
      bseg_add(x, &seg, index, b, (int)k, c, cap);
    }
  }
  if (x->ctrl_code) add_event(x->j, x->ctrl_code, 0, 0, 0, 1);

  /* The last segment is planned as flushed. Rows of a cut job may stop at any whole prefix of
     their updates, except that a segment still open at an index fault is never written: nothing
     after the faulting index can close it. */
  x->flushing_open = x->stop_code == ST_INDEX_FAULT;
  bseg_flush(x, &seg);
  x->flushing_open = 0;
  for (i = 0; i < cap; i++) free(seg.u[i].g);
  free(seg.u);
  free(seg.slot);
  free(o);
  free(g);
  free(c);
}

/* BACKWARD SUBMISSION */
static void bwd_submit_gradients(uint64_t *grad, uint64_t *gstride, long long nb)
{
  desc_t d;
  uint64_t stride, base;
  long long b;
  int e;
  if (js.table >= num_tables) d.dim = 4;
  else d = epochs[epoch_count - 1][js.table];
  if (d.dim < 4 || d.dim > 1024) d.dim = 4;
  stride = js.gstride ? (uint64_t)js.gstride : (uint64_t)(4 * d.dim + 63) / 64 * 64;
  base = (uint64_t)emb_alloc((nb ? nb : 1) * (long long)stride + 64, 4096);
  region_add(base, (uint64_t)(nb ? nb : 1) * stride + 64, REG_NOISE);
  for (b = 0; b < nb; b++)
    for (e = 0; e < d.dim; e++)
      mem_wle(base + (uint64_t)b * stride + 4 * (uint64_t)e,
              gen_f32(next_rand(&rng_job), js.gmix ? MIX_SPECIAL : MIX_MODERATE), 4);
  if (js.gerr_bag >= 0 && js.gerr_bag < nb)
    emb_mem_err_rule((long long)(base + (uint64_t)js.gerr_bag * stride),
                     (long long)(base + (uint64_t)js.gerr_bag * stride + 4 * (uint64_t)d.dim), 2, 0);
  *grad = base;
  *gstride = stride;
}

static void bwd_submit(job_t *j)
{
  uint8_t *c = j->cmd;
  bjob_t *x = (bjob_t *)calloc(1, sizeof(bjob_t));
  desc_t *d = &x->d;
  int bad = 0;
  j->bwd = x;
  x->j = j;
  x->table = c[2];
  x->isize = (c[1] & 2) ? 8 : 4;
  x->wflag = (c[1] >> 2) & 1;
  x->pool = c[3] & 3;
  x->opt = js.opt ? 1 : 0;
  x->lean = (int)js.lean;
  x->nb = (int)cmd_get(c, 0x04, 4);
  x->offs = cmd_get(c, 0x08, 8);
  x->idx = cmd_get(c, 0x10, 8);
  x->wgt = cmd_get(c, 0x18, 8);
  x->grad = cmd_get(c, 0x20, 8);
  x->gstride = cmd_get(c, 0x28, 4);
  x->lr = (uint32_t)js.lr;
  x->eps = (uint32_t)js.eps;
  c[3] = (uint8_t)(c[3] | (x->opt << 4));
  if (x->table < num_tables) *d = epochs[epoch_count - 1][x->table];
  if (d->valid) x->state = x->opt ? bwd_state_for(d) : 0;
  if (d->valid && region_find(d->base)) region_find(d->base)->bwd_watch = 1;
  if (x->state && region_find(x->state)) region_find(x->state)->bwd_watch = 1;
  if (js.misalign == 4) x->gstride = (uint64_t)((4 * d->dim - 1) / 64 * 64);
  if (js.misalign == 5) x->state += 2;
  if (js.misalign == 6) x->gstride += 4;
  cmd_put(c, 0x28, x->gstride, 4);
  cmd_put(c, 0x30, x->lr, 4);
  cmd_put(c, 0x34, x->eps, 4);
  cmd_put(c, 0x38, x->state, 8);

  /* dispatch checks in order, output format and flag 3 mean nothing here */
  if (x->table >= num_tables || !d->valid) bad = 1 << ST_BAD_TABLE;
  else if (d->fmt >= FMT_INT8 || x->pool == POOL_MAX) bad = 1 << ST_UNSUPPORTED;
  else if (x->offs % x->isize || x->idx % x->isize ||
           (x->pool == POOL_WSUM && (!x->wflag || x->wgt % 4)) || x->grad % 64 ||
           x->gstride % 64 || x->gstride < 4 * (uint64_t)d->dim || (x->opt && x->state % 4))
    bad = 1 << ST_BAD_COMMAND;
  x->reject = bad;
  if (bad) return;
  bwd_pending[x->table]++;
  bwd_plan(x);
}

/* BACKWARD CHECKS */
static int bent_compare(bent_t *e, const char *when)
{
  static uint8_t got[4200];
  int i;
  mem_read(e->addr, e->nbytes + e->pad, got);
  if (e->unknown) {
    /* after a failed write the contents are the memory's own */
    memcpy(e->cur, got, (size_t)(e->nbytes + e->pad));
    e->unknown = 0;
    return 0;
  }
  for (i = 0; i < e->nbytes + e->pad; i++) {
    if (got[i] != e->cur[i]) {
      int w = i & ~3;
      uint32_t gv = 0, ev = 0;
      memcpy(&gv, got + w, 4);
      memcpy(&ev, e->cur + w, 4);
      if (i >= e->nbytes)
        failf("%s: table %d %s at 0x%llx: byte %d past the row was written", when, e->table,
              e->nbytes == 4 ? "state word" : "row", (long long)e->addr, i);
      else
        failf("%s: table %d %s at 0x%llx: bytes %d..%d expected 0x%08x, seen 0x%08x", when, e->table,
              e->nbytes == 4 ? "state word" : "row", (long long)e->addr, w, w + 3, ev, gv);
      return 1;
    }
  }
  return 0;
}

/* A cut job leaves each row at a whole prefix of its updates, the row and its state at the same one */
static void bwd_check_cut(bjob_t *x)
{
  static uint8_t got[4200], sgot[4];
  job_t *j = x->j;
  int i, p, bad = 0;
  if (x->lean) {
    failf("ring %d cmd %d: cut backward job submitted without history", j->ring, j->k);
    return;
  }
  for (i = 0; i < x->nt && bad < 5; i++) {
    btouch_t *t = &x->t[i];
    int found = -1, row_any = 0, last = t->v_count - t->in_open;
    mem_read(t->row->addr, t->row->nbytes, got);
    if (t->state) mem_read(t->state->addr, 4, sgot);
    for (p = 0; p <= last; p++) {
      int rm = !memcmp(got, t->row->ver[t->v_before + p], (size_t)t->row->nbytes);
      int sm = !t->state || !memcmp(sgot, t->state->ver[t->s_before + p], 4);
      row_any |= rm;
      if (rm && sm) {
        found = p;
        break;
      }
    }
    if (found < 0) {
      bad++;
      failf("ring %d cmd %d (%s): table %d row at 0x%llx %s", j->ring, j->k, status_name[j->status],
            x->table, (long long)t->row->addr,
            row_any ? "and its state word were left by different numbers of updates"
            : t->in_open && !memcmp(got, t->row->ver[t->v_before + t->v_count], (size_t)t->row->nbytes)
                ? "was updated from the segment open at the index fault"
                : "matches no whole prefix of its updates");
      continue;
    }
    if (found != t->v_count) {
      if (bwd_pending[x->table])
        failf("ring %d cmd %d: a later backward job on table %d was planned on rows this cut job left "
              "unknown",
              j->ring, j->k, x->table);
      memcpy(t->row->cur, got, (size_t)t->row->nbytes);
      bent_push(t->row);
      if (t->state) {
        memcpy(t->state->cur, sgot, 4);
        bent_push(t->state);
      }
    }
  }
}

static void bwd_check_job(job_t *j)
{
  bjob_t *x = j->bwd;
  int allowed, abort_ok = rings[j->ring]->abort_ok, i;
  if (!x) {
    failf("ring %d cmd %d: backward job without a plan", j->ring, j->k);
    return;
  }
  if (j->first_seq != 0) failf("ring %d cmd %d: backward job with sequence %u", j->ring, j->k, j->first_seq);
  if (x->reject) {
    allowed = x->reject | (abort_ok << ST_ABORTED);
    if (!((allowed >> j->status) & 1))
      failf("ring %d cmd %d: backward status %s, expected %s", j->ring, j->k,
            status_name[j->status % 10], status_name[__builtin_ctz(x->reject)]);
    if (j->bags != 0) failf("ring %d cmd %d: %d bags for a rejected backward job", j->ring, j->k, j->bags);
    return;
  }
  bwd_pending[x->table]--;
  allowed = 0;
  if (x->stop_code) allowed |= 1 << x->stop_code;
  if (x->ctrl_code) allowed |= 1 << ST_CTRL_ERROR;
  if (x->row_fault) allowed |= 1 << ST_ROW_FAULT;
  if (x->write_err) allowed |= 1 << ST_WRITE_ERROR;
  if (!allowed) allowed = 1 << ST_OK;
  if (abort_ok) allowed |= 1 << ST_ABORTED;
  if (j->status > 9 || !((allowed >> j->status) & 1)) {
    failf("ring %d cmd %d: backward status %d (%s), allowed mask 0x%x", j->ring, j->k, j->status,
          j->status <= 9 ? status_name[j->status] : "?", allowed);
    return;
  }
  if (j->cmd[2] != x->table) failf("ring %d cmd %d: backward record table", j->ring, j->k);
  if (j->zrows > x->oor + x->zero_upd)
    failf("ring %d cmd %d: %d zero rows in the record, at most %d", j->ring, j->k, j->zrows,
          x->oor + x->zero_upd);
  if (j->bags > x->nb) failf("ring %d cmd %d: %d bags, the job has %d", j->ring, j->k, j->bags, x->nb);

  if (j->status == ST_OK || j->status == ST_WRITE_ERROR) {
    if (j->bags != x->nb)
      failf("ring %d cmd %d: %d bags in the record, the job has %d", j->ring, j->k, j->bags, x->nb);
    if (j->zrows != x->oor + x->zero_upd)
      failf("ring %d cmd %d: %d zero rows in the record, expected %d", j->ring, j->k, j->zrows,
            x->oor + x->zero_upd);
    if (j->status == ST_WRITE_ERROR) j->need_fault_code = 6;
    if (bwd_pending[x->table] == 0) {
      int bad = 0;
      for (i = 0; i < x->nt && bad < 5; i++) {
        bad += bent_compare(x->t[i].row, "backward record");
        if (x->t[i].state) bad += bent_compare(x->t[i].state, "backward record");
      }
    }
    return;
  }
  for (i = 0; i < j->nev; i++) j->ev[i].must = 0;
  if (j->status == ST_INDEX_FAULT) j->need_fault_code = 1;
  if (j->status == ST_ROW_FAULT) j->need_fault_code = 2;
  if (j->status == ST_CTRL_ERROR) j->need_fault_code = x->ctrl_code;
  if (j->status == ST_BAD_OFFSETS) j->need_fault_code = 8;
  bwd_check_cut(x);
}

/* Bytes of a watched table or state region outside every expected row were never written */
static void bwd_stray_check(void)
{
  uint64_t i;
  int bad = 0, b;
  for (i = 0; i < page_cap && bad < 5; i++) {
    uint64_t base;
    if (!pages[i].key) continue;
    base = (pages[i].key - 1) << 12;
    for (b = 0; b < PAGE_BYTES && bad < 5; b++) {
      uint64_t a = base + (uint64_t)b, off, start;
      region_t *r = region_find(a);
      bent_t *e;
      if (!r || !r->bwd_watch || pages[i].data[b] == gen_byte(a)) continue;
      off = a - r->base;
      if (r->kind == REG_STATE) start = a & ~3ull;
      else start = r->base + off / (uint64_t)r->stride * (uint64_t)r->stride;
      e = bent_find(start, 0, 0, 0, 0);
      if (e && a - start < (uint64_t)(e->nbytes + e->pad)) continue;
      failf("byte at 0x%llx in a %s region changed, no backward update covers it", (long long)a,
            r->kind == REG_STATE ? "state" : "table");
      bad++;
    }
  }
}

static void bwd_final_check(void)
{
  uint64_t i;
  int bad = 0;
  for (i = 0; i < bent_cap && bad < 10; i++)
    if (bents[i]) bad += bent_compare(bents[i], "final table");
  bwd_stray_check();
}

int emb_bwd_compare(void)
{
  uint64_t i;
  int bad = 0;
  for (i = 0; i < bent_cap && bad < 10; i++)
    if (bents[i]) bad += bent_compare(bents[i], "table check");
  return bad;
}

int emb_bwd_updates(int ring, int index)
{
  job_t *j = rings[ring]->jobs[index & 0xFFFF];
  return j && j->bwd ? j->bwd->updates : -1;
}

int emb_bwd_segments(int ring, int index)
{
  job_t *j = rings[ring]->jobs[index & 0xFFFF];
  return j && j->bwd ? j->bwd->segments : -1;
}

/* A forward bag of one row read without a barrier may see any whole version of the row */
static int bwd_fwd_any_ok(jobctx_t *x, int b, const uint8_t *got, int got_bytes)
{
  static bagres_t res;
  static uint8_t want[MAX_DIM * 4];
  const desc_t *d = x->d;
  uint64_t k = x->o[b];
  int64_t index;
  bent_t *en;
  int v, e;
  if (x->o[b + 1] - k != 1 || got_bytes != x->bag_bytes || x->pool != POOL_SUM) return 0;
  if (x->isize == 8) index = (int64_t)mem_le(x->idx + k * 8, 8);
  else index = (int32_t)mem_le(x->idx + k * 4, 4);
  if (index < 0 || (uint64_t)index >= d->rows) return 0;
  en = bent_find(d->base + (uint64_t)index * (uint64_t)d->stride, 0, 0, 0, 0);
  if (!en) return 0;
  for (v = 0; v < en->nver; v++) {
    for (e = 0; e < d->dim; e++) res.acc[e] = elem_of(d, en->ver[v], e);
    bag_bytes_of(x, &res, want);
    if (!memcmp(want, got, (size_t)x->bag_bytes)) {
      fwd_any_seen[en->nver == 1 ? 0 : v == 0 ? 1 : v == en->nver - 1 ? 3 : 2]++;
      return 1;
    }
  }
  return 0;
}

/* Bags matched by bwd_fwd_any_ok: row never updated, first version, a middle one, the last one */
int emb_fwd_any_seen(int which) { return which >= 0 && which < 4 ? fwd_any_seen[which] : -1; }
