#ifndef EMB_NUM_H
#define EMB_NUM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* FP32 arithmetic, round to nearest even, subnormals kept, canonical NaN */
uint32_t emb_f32_add(uint32_t a, uint32_t b);
uint32_t emb_f32_mul(uint32_t a, uint32_t b);
uint32_t emb_f32_max(uint32_t a, uint32_t b);

/* format conversions */
uint32_t emb_f16_to_f32(uint16_t h);
uint32_t emb_bf16_to_f32(uint16_t h);
uint16_t emb_f32_to_f16(uint32_t f);
uint16_t emb_f32_to_bf16(uint32_t f);

/* add(mul(scale, q), bias), q an unsigned code */
uint32_t emb_dequant(uint32_t q, uint32_t scale, uint32_t bias);

/* 1 / n rounded to FP32, 0 gives +0 */
uint32_t emb_recip_u32(uint32_t n);

/* table seed plus one Newton step */
uint32_t emb_rsqrt(uint32_t x);

/* seed table entry, index is the exponent parity then the top 11 fraction bits */
uint32_t emb_rsqrt_seed(uint32_t index);

/* row bytes of a table format to dim FP32 elements */
void emb_row_to_f32(const uint8_t *row, uint32_t fmt, uint32_t scale_layout,
                    uint32_t dim, uint32_t *out);

/* One bag of n converted rows of dim FP32 elements, pool as in the command
   mode field. zero[i] set replaces row i by +0. Returns 1 for an empty bag. */
int emb_pool(uint32_t pool, const uint32_t *rows, const uint32_t *weights,
             const uint8_t *zero, uint32_t n, uint32_t dim, uint32_t *out);

/* elementwise over arrays */
enum emb_num_op {
  EMB_NUM_ADD,
  EMB_NUM_MUL,
  EMB_NUM_MAX,
  EMB_NUM_F16_TO_F32,
  EMB_NUM_BF16_TO_F32,
  EMB_NUM_F32_TO_F16,
  EMB_NUM_F32_TO_BF16,
  EMB_NUM_DEQUANT, /* a code, b scale, c bias */
  EMB_NUM_RECIP,
  EMB_NUM_RSQRT
};

void emb_num_array(uint32_t op, const uint32_t *a, const uint32_t *b,
                   const uint32_t *c, uint32_t *out, uint64_t count);

#ifdef __cplusplus
}
#endif

#endif
