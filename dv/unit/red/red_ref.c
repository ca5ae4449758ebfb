#include "emb_num.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BAG_TABLE 256
#define OUT_BYTES_MAX 4096

enum { POOL_SUM, POOL_WSUM, POOL_MEAN, POOL_MAX };
enum { OFMT_FP32, OFMT_FP16, OFMT_BF16 };

struct bag {
  int live;
  int id;
  uint32_t dim;
  uint32_t n;
  uint32_t pool;
  uint32_t ofmt;
  int cut;
  uint32_t *rows;
  uint32_t *weights;
  uint8_t *zero;
  uint8_t out[OUT_BYTES_MAX];
};

static struct bag bags[BAG_TABLE];
static int next_id;
static uint64_t rng_state;

/* RANDOM NUMBERS */
static uint64_t rng_next(void)
{
  uint64_t z;

  rng_state += 0x9E3779B97F4A7C15ull;
  z = rng_state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t rng_below(uint32_t n) { return (uint32_t)(rng_next() % n); }

static uint32_t make_f32(uint32_t sign, uint32_t biased, uint32_t fraction)
{
  return (sign << 31) | (biased << 23) | (fraction & 0x7FFFFFu);
}

/* Special values as emb_deq delivers them, so a NaN is always canonical. */
static uint32_t special_value(void)
{
  uint32_t sign = rng_below(2);

  switch (rng_below(8)) {
  case 0:
    return make_f32(sign, 0, 0);
  case 1:
    return make_f32(sign, 0xFF, 0);
  case 2:
    return 0x7FC00000u;
  case 3:
  case 4:
    return make_f32(sign, 0, (uint32_t)rng_next() | 1u);
  case 5:
    return make_f32(sign, 0xFE, 0x7FFFFFu);
  case 6:
    return make_f32(sign, 1, (uint32_t)rng_next());
  default:
    return make_f32(sign, 0, 1);
  }
}

/* Mostly modest magnitudes so that sums stay meaningful, with tails into
   the FP16 subnormal and overflow ranges to exercise output rounding. */
static uint32_t ordinary_value(void)
{
  uint32_t sign = rng_below(2);
  uint32_t pick = rng_below(100);
  uint32_t biased;

  if (pick < 80)
    biased = 120 + rng_below(15);
  else if (pick < 88)
    biased = 97 + rng_below(60);
  else if (pick < 94)
    biased = 100 + rng_below(14);
  else
    biased = 140 + rng_below(8);
  return make_f32(sign, biased, (uint32_t)rng_next());
}

static uint32_t weight_value(void)
{
  return make_f32(rng_below(4) == 0, 124 + rng_below(7), (uint32_t)rng_next());
}

static struct bag *find_bag(int id)
{
  struct bag *bag = &bags[id % BAG_TABLE];

  if (!bag->live || bag->id != id) {
    fprintf(stderr, "red_ref: bag %d is not live\n", id);
    abort();
  }
  return bag;
}

static void store_le(uint8_t *dest, uint32_t value, int bytes)
{
  int k;

  for (k = 0; k < bytes; k++)
    dest[k] = (uint8_t)(value >> (8 * k));
}

static void compute_output(struct bag *bag)
{
  uint32_t *pooled = (uint32_t *)calloc(bag->dim, sizeof(uint32_t));
  uint32_t element;

  if (!bag->cut)
    emb_pool(bag->pool, bag->rows, bag->weights, bag->zero, bag->n, bag->dim, pooled);

  memset(bag->out, 0, sizeof(bag->out));
  for (element = 0; element < bag->dim; element++) {
    uint32_t value = bag->cut ? 0u : pooled[element];

    if (bag->ofmt == OFMT_FP16)
      store_le(bag->out + 2 * element, emb_f32_to_f16(value), 2);
    else if (bag->ofmt == OFMT_BF16)
      store_le(bag->out + 2 * element, emb_f32_to_bf16(value), 2);
    else
      store_le(bag->out + 4 * element, value, 4);
  }
  free(pooled);
}

/* DPI FUNCTIONS */
void red_init(int seed)
{
  int k;

  for (k = 0; k < BAG_TABLE; k++) {
    if (bags[k].live) {
      free(bags[k].rows);
      free(bags[k].weights);
      free(bags[k].zero);
    }
    memset(&bags[k], 0, sizeof(bags[k]));
  }
  next_id = 0;
  rng_state = 0x243F6A8885A308D3ull ^ ((uint64_t)(uint32_t)seed << 17);
}

/* Draws the rows, weights and zero rows of a new bag and returns its id.
   special, weight_special and cancel are in parts per thousand, zero_pct in
   percent. */
int red_bag_new(int dim, int n, int pool, int ofmt, int special, int weight_special,
                int zero_pct, int cancel)
{
  int id = next_id++;
  struct bag *bag = &bags[id % BAG_TABLE];
  uint32_t row, element;

  if (bag->live) {
    fprintf(stderr, "red_ref: more than %d bags live\n", BAG_TABLE);
    abort();
  }
  memset(bag, 0, sizeof(*bag));
  bag->live = 1;
  bag->id = id;
  bag->dim = (uint32_t)dim;
  bag->n = (uint32_t)n;
  bag->pool = (uint32_t)pool;
  bag->ofmt = (uint32_t)ofmt;
  bag->rows = (uint32_t *)calloc((size_t)(n ? n : 1) * (size_t)dim, sizeof(uint32_t));
  bag->weights = (uint32_t *)calloc((size_t)(n ? n : 1), sizeof(uint32_t));
  bag->zero = (uint8_t *)calloc((size_t)(n ? n : 1), 1);

  for (row = 0; row < bag->n; row++) {
    bag->zero[row] = rng_below(100) < (uint32_t)zero_pct;
    if (pool != POOL_WSUM)
      bag->weights[row] = 0x3F800000u;
    else if (rng_below(1000) < (uint32_t)weight_special)
      bag->weights[row] = special_value();
    else
      bag->weights[row] = weight_value();

    for (element = 0; element < bag->dim; element++) {
      uint32_t *slot = &bag->rows[(size_t)row * bag->dim + element];

      if (row > 0 && rng_below(1000) < (uint32_t)cancel)
        *slot = slot[-(long)bag->dim] ^ 0x80000000u;
      else if (rng_below(1000) < (uint32_t)special)
        *slot = special_value();
      else
        *slot = ordinary_value();
    }
  }
  compute_output(bag);
  return id;
}

int red_elem(int id, int row, int element)
{
  struct bag *bag = find_bag(id);

  if (bag->zero[row])
    return 0;
  return (int)bag->rows[(size_t)row * bag->dim + (uint32_t)element];
}

int red_weight(int id, int row) { return (int)find_bag(id)->weights[row]; }

int red_zero(int id, int row) { return find_bag(id)->zero[row]; }

void red_bag_cut(int id)
{
  struct bag *bag = find_bag(id);

  bag->cut = 1;
  compute_output(bag);
}

/* 32-bit word k of the packed output bytes, zero past the bag's end */
int red_out_word32(int id, int k)
{
  struct bag *bag = find_bag(id);
  const uint8_t *bytes = bag->out + 4 * k;

  if (k < 0 || 4 * k >= OUT_BYTES_MAX)
    return 0;
  return (int)((uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
               (uint32_t)bytes[3] << 24);
}

/* Prints the inputs of one element, for a failure case */
void red_describe(int id, int element)
{
  struct bag *bag = find_bag(id);
  uint32_t row;

  printf("  inputs of element %d (row: value%s):", element,
         bag->pool == POOL_WSUM ? " x weight" : "");
  for (row = 0; row < bag->n; row++) {
    if (row % 6 == 0)
      printf("\n   ");
    if (bag->zero[row])
      printf(" %u:ZERO", row);
    else
      printf(" %u:%08x", row, bag->rows[(size_t)row * bag->dim + (uint32_t)element]);
    if (bag->pool == POOL_WSUM)
      printf("x%08x", bag->weights[row]);
  }
  printf("\n");
  fflush(stdout);
}

void red_bag_free(int id)
{
  struct bag *bag = find_bag(id);

  free(bag->rows);
  free(bag->weights);
  free(bag->zero);
  memset(bag, 0, sizeof(*bag));
}

#ifdef __cplusplus
}
#endif
