#include "emb_num.h"

#ifdef __cplusplus
extern "C" {
#endif

unsigned int bwd_add(unsigned int a, unsigned int b) { return emb_f32_add(a, b); }

unsigned int bwd_mul(unsigned int a, unsigned int b) { return emb_f32_mul(a, b); }

unsigned int bwd_recip(unsigned int n) { return emb_recip_u32(n); }

#ifdef __cplusplus
}
#endif
