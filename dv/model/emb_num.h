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

#ifdef __cplusplus
}
#endif

#endif
