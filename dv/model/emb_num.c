#include "emb_num.h"

#include <stddef.h>

#define F32_QNAN 0x7FC00000u
#define F16_QNAN 0x7E00u
#define BF16_QNAN 0x7FC0u
#define F32_INF 0x7F800000u
#define F32_SIGN 0x80000000u
#define F32_ONE_HALF 0x3F000000u
#define F32_ONE 0x3F800000u
#define F32_TWO_POW_24 0x4B800000u
#define F32_TWO_POW_12 0x45800000u

enum { FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4 };
enum { POOL_SUM, POOL_WSUM, POOL_MEAN, POOL_MAX };

/* The model is integer arithmetic throughout, so its results do not depend
   on the host rounding mode or on FTZ/DAZ set by other code in the process. */

/* FORMATS */
struct fp_format {
  int mant_bits;
  int exp_bits;
};

static const struct fp_format fmt_f32 = {23, 8};
static const struct fp_format fmt_f16 = {10, 5};
static const struct fp_format fmt_bf16 = {7, 8};

/* ROUNDING */

/* Round sig x 2^scale (sig non-zero) to nearest even in the format. */
static uint32_t round_pack(const struct fp_format *fmt, uint32_t sign, int scale,
                           uint64_t sig)
{
  int bias = (1 << (fmt->exp_bits - 1)) - 1;
  int lsb_min = 1 - bias - fmt->mant_bits;
  int top = 63 - __builtin_clzll(sig);
  int shift = top - fmt->mant_bits;
  uint32_t sign_bit = sign << (fmt->mant_bits + fmt->exp_bits);
  uint64_t q;

  if (shift < lsb_min - scale)
    shift = lsb_min - scale;

  if (shift <= 0) {
    q = sig << -shift;
  } else if (shift > 100) {
    q = 0;
  } else {
    unsigned __int128 wide = sig;
    unsigned __int128 rem;
    unsigned __int128 half = (unsigned __int128)1 << (shift - 1);

    q = (uint64_t)(wide >> shift);
    rem = wide - ((unsigned __int128)q << shift);
    if (rem > half || (rem == half && (q & 1)))
      q++;
  }
  scale += shift;

  if (q >> (fmt->mant_bits + 1)) {
    q >>= 1;
    scale++;
  }

  if (q >> fmt->mant_bits) {
    int biased = scale + fmt->mant_bits + bias;
    uint32_t exp_max = (1u << fmt->exp_bits) - 1;

    if (biased >= (int)exp_max)
      return sign_bit | (exp_max << fmt->mant_bits);
    return sign_bit | ((uint32_t)biased << fmt->mant_bits) |
           (uint32_t)(q & ((1u << fmt->mant_bits) - 1));
  }
  return sign_bit | (uint32_t)q;
}

/* FP32 FIELDS */
static int f32_is_nan(uint32_t a) { return (a & 0x7FFFFFFFu) > F32_INF; }
static int f32_is_inf(uint32_t a) { return (a & 0x7FFFFFFFu) == F32_INF; }
static int f32_is_zero(uint32_t a) { return (a & 0x7FFFFFFFu) == 0; }

/* finite non-zero only */
static void f32_unpack(uint32_t a, int *scale, uint64_t *sig)
{
  uint32_t biased = (a >> 23) & 0xFF;
  uint32_t frac = a & 0x7FFFFF;

  if (biased == 0) {
    *sig = frac;
    *scale = -149;
  } else {
    *sig = frac | 0x800000;
    *scale = (int)biased - 150;
  }
}

static uint32_t f32_canonical(uint32_t a) { return f32_is_nan(a) ? F32_QNAN : a; }

static uint32_t u32_to_f32(uint32_t q)
{
  if (q == 0)
    return 0;
  return round_pack(&fmt_f32, 0, 0, q);
}

/* ARITHMETIC */
uint32_t emb_f32_add(uint32_t a, uint32_t b)
{
  uint32_t sign;
  int scale_a, scale_b, shift;
  uint64_t sig_a, sig_b, wide_a, wide_b, sum;

  if (f32_is_nan(a) || f32_is_nan(b))
    return F32_QNAN;
  if (f32_is_inf(a)) {
    if (f32_is_inf(b) && ((a ^ b) & F32_SIGN))
      return F32_QNAN;
    return a;
  }
  if (f32_is_inf(b))
    return b;
  if (f32_is_zero(a) && f32_is_zero(b))
    return a & b;
  if (f32_is_zero(a))
    return b;
  if (f32_is_zero(b))
    return a;

  /* larger magnitude first */
  if ((b & 0x7FFFFFFFu) > (a & 0x7FFFFFFFu)) {
    uint32_t swap = a;
    a = b;
    b = swap;
  }
  sign = a >> 31;
  f32_unpack(a, &scale_a, &sig_a);
  f32_unpack(b, &scale_b, &sig_b);

  /* Align with 32 guard bits and fold the bits shifted out into bit 0, so the
     sticky information survives a subtraction. */
  shift = scale_a - scale_b;
  wide_a = sig_a << 32;
  wide_b = sig_b << 32;
  if (shift >= 63) {
    wide_b = 1;
  } else if (shift > 0) {
    uint64_t lost = wide_b & ((1ull << shift) - 1);
    wide_b = (wide_b >> shift) | (lost != 0);
  }

  if ((a ^ b) & F32_SIGN)
    sum = wide_a - wide_b;
  else
    sum = wide_a + wide_b;
  if (sum == 0)
    return 0;
  return round_pack(&fmt_f32, sign, scale_a - 32, sum);
}

uint32_t emb_f32_mul(uint32_t a, uint32_t b)
{
  uint32_t sign = (a ^ b) >> 31;
  int scale_a, scale_b;
  uint64_t sig_a, sig_b;

  if (f32_is_nan(a) || f32_is_nan(b))
    return F32_QNAN;
  if (f32_is_inf(a) || f32_is_inf(b)) {
    if (f32_is_zero(a) || f32_is_zero(b))
      return F32_QNAN;
    return (sign << 31) | F32_INF;
  }
  if (f32_is_zero(a) || f32_is_zero(b))
    return sign << 31;

  f32_unpack(a, &scale_a, &sig_a);
  f32_unpack(b, &scale_b, &sig_b);
  return round_pack(&fmt_f32, sign, scale_a + scale_b, sig_a * sig_b);
}

/* Sign-magnitude to an unsigned key in numeric order, -0 just below +0. */
static uint32_t f32_order_key(uint32_t a) { return (a & F32_SIGN) ? ~a : (a | F32_SIGN); }

uint32_t emb_f32_max(uint32_t a, uint32_t b)
{
  if (f32_is_nan(a) || f32_is_nan(b))
    return F32_QNAN;
  return f32_order_key(a) >= f32_order_key(b) ? a : b;
}

/* CONVERSIONS */
uint32_t emb_f16_to_f32(uint16_t h)
{
  uint32_t sign = h >> 15;
  uint32_t biased = (h >> 10) & 0x1F;
  uint32_t frac = h & 0x3FF;

  if (biased == 0x1F)
    return frac ? F32_QNAN : ((sign << 31) | F32_INF);
  if (biased == 0 && frac == 0)
    return sign << 31;
  if (biased == 0)
    return round_pack(&fmt_f32, sign, -24, frac);
  return round_pack(&fmt_f32, sign, (int)biased - 25, frac | 0x400);
}

uint32_t emb_bf16_to_f32(uint16_t h)
{
  uint32_t wide = (uint32_t)h << 16;

  return f32_canonical(wide);
}

static uint16_t f32_to_narrow(uint32_t f, const struct fp_format *fmt, uint16_t qnan)
{
  uint32_t sign = f >> 31;
  uint32_t sign_bit = sign << (fmt->mant_bits + fmt->exp_bits);
  uint32_t inf = ((1u << fmt->exp_bits) - 1) << fmt->mant_bits;
  int scale;
  uint64_t sig;

  if (f32_is_nan(f))
    return qnan;
  if (f32_is_inf(f))
    return (uint16_t)(sign_bit | inf);
  if (f32_is_zero(f))
    return (uint16_t)sign_bit;
  f32_unpack(f, &scale, &sig);
  return (uint16_t)round_pack(fmt, sign, scale, sig);
}

uint16_t emb_f32_to_f16(uint32_t f) { return f32_to_narrow(f, &fmt_f16, F16_QNAN); }

uint16_t emb_f32_to_bf16(uint32_t f) { return f32_to_narrow(f, &fmt_bf16, BF16_QNAN); }

uint32_t emb_dequant(uint32_t q, uint32_t scale, uint32_t bias)
{
  return emb_f32_add(emb_f32_mul(scale, u32_to_f32(q)), bias);
}

/* RECIPROCAL */

/* Long division in integers. Double division followed by a cast to float is
   not used because it rounds twice: an exhaustive run over every 32-bit n
   found 17 values (846731599 is the smallest) where it is one ulp off. */
uint32_t emb_recip_u32(uint32_t n)
{
  int top;
  uint64_t dividend, quotient, remainder;

  if (n == 0)
    return 0;
  top = 31 - __builtin_clz(n);
  if ((n & (n - 1)) == 0)
    return (uint32_t)(127 - top) << 23;

  /* 1/n lies in (2^-(top+1), 2^-top), 25 quotient bits plus a remainder */
  dividend = 1ull << (top + 25);
  quotient = dividend / n;
  remainder = dividend % n;
  return round_pack(&fmt_f32, 0, -(top + 26), (quotient << 1) | (remainder != 0));
}

/* RECIPROCAL SQUARE ROOT */
#define RSQRT_INDEX_BITS 12
#define RSQRT_ENTRIES (1u << RSQRT_INDEX_BITS)

static uint32_t rsqrt_table[RSQRT_ENTRIES];
static int rsqrt_table_ready;

static uint64_t isqrt_u64(uint64_t v)
{
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;

  while (bit > v)
    bit >>= 2;
  while (bit != 0) {
    if (v >= root + bit) {
      v -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

/* Entry i covers m x 2^p in [(1 + f/2048) 2^p, (1 + (f+1)/2048) 2^p), with
   p = i[11] and f = i[10:0]. Its midpoint is v = N 2^p / 4096 with
   N = 4097 + 2f. The entry is round(X / 2) x 2^-24 with
   X = 2^25 / sqrt(v) = 2^31 / sqrt(N 2^p), from the integer square root.
   X is never an odd integer, so X / 2 is never a tie, and X < 2^25 keeps
   every entry in [0.5, 1). */
static void rsqrt_table_init(void)
{
  uint32_t index;

  for (index = 0; index < RSQRT_ENTRIES; index++) {
    uint64_t parity = index >> 11;
    uint64_t midpoint = (4097 + 2 * (uint64_t)(index & 0x7FF)) << parity;
    uint64_t twice = isqrt_u64((1ull << 62) / midpoint);
    uint64_t mant = (twice + 1) >> 1;

    rsqrt_table[index] = (126u << 23) | (uint32_t)(mant & 0x7FFFFF);
  }
  rsqrt_table_ready = 1;
}

uint32_t emb_rsqrt_seed(uint32_t index)
{
  if (!rsqrt_table_ready)
    rsqrt_table_init();
  return rsqrt_table[index & (RSQRT_ENTRIES - 1)];
}

static uint32_t rsqrt_normal(uint32_t x)
{
  int exponent = (int)((x >> 23) & 0xFF) - 127;
  int parity = exponent & 1;
  int half_exponent = (exponent - parity) / 2;
  uint32_t index = ((uint32_t)parity << 11) | ((x >> 12) & 0x7FF);
  uint32_t seed = emb_rsqrt_seed(index);
  uint32_t y0, half_y0, residual;

  /* scaling the seed only moves its exponent, it stays normal */
  y0 = (uint32_t)((int32_t)seed - half_exponent * (1 << 23));

  residual = emb_f32_add(F32_ONE, emb_f32_mul(emb_f32_mul(x, y0), y0) ^ F32_SIGN);
  half_y0 = emb_f32_mul(F32_ONE_HALF, y0);
  return emb_f32_add(y0, emb_f32_mul(half_y0, residual));
}

uint32_t emb_rsqrt(uint32_t x)
{
  if (f32_is_nan(x))
    return F32_QNAN;
  if (f32_is_zero(x))
    return (x & F32_SIGN) | F32_INF;
  if (x & F32_SIGN)
    return F32_QNAN;
  if (f32_is_inf(x))
    return 0;
  if ((x >> 23) == 0)
    return emb_f32_mul(rsqrt_normal(emb_f32_mul(x, F32_TWO_POW_24)), F32_TWO_POW_12);
  return rsqrt_normal(x);
}

/* ROW CONVERSION */
static uint32_t load_le(const uint8_t *bytes, int count)
{
  uint32_t value = 0;
  int k;

  for (k = count - 1; k >= 0; k--)
    value = (value << 8) | bytes[k];
  return value;
}

void emb_row_to_f32(const uint8_t *row, uint32_t fmt, uint32_t scale_layout,
                    uint32_t dim, uint32_t *out)
{
  uint32_t element;
  uint32_t code_bytes = (fmt == FMT_INT4) ? (dim + 1) / 2 : dim;
  uint32_t scale = 0;
  uint32_t bias = 0;

  /* scale and bias follow the codes */
  if (fmt == FMT_INT8 || fmt == FMT_INT4) {
    if (scale_layout) {
      scale = load_le(row + code_bytes, 4);
      bias = load_le(row + code_bytes + 4, 4);
    } else {
      scale = emb_f16_to_f32((uint16_t)load_le(row + code_bytes, 2));
      bias = emb_f16_to_f32((uint16_t)load_le(row + code_bytes + 2, 2));
    }
  }

  for (element = 0; element < dim; element++) {
    switch (fmt) {
    case FMT_FP32:
      out[element] = f32_canonical(load_le(row + 4 * element, 4));
      break;
    case FMT_FP16:
      out[element] = emb_f16_to_f32((uint16_t)load_le(row + 2 * element, 2));
      break;
    case FMT_BF16:
      out[element] = emb_bf16_to_f32((uint16_t)load_le(row + 2 * element, 2));
      break;
    case FMT_INT8:
      out[element] = emb_dequant(row[element], scale, bias);
      break;
    case FMT_INT4:
      out[element] = emb_dequant((row[element / 2] >> (4 * (element & 1))) & 0xF, scale, bias);
      break;
    default:
      out[element] = 0;
      break;
    }
  }
}

/* POOLING */
int emb_pool(uint32_t pool, const uint32_t *rows, const uint32_t *weights,
             const uint8_t *zero, uint32_t n, uint32_t dim, uint32_t *out)
{
  uint32_t element, row;
  uint32_t recip = emb_recip_u32(n);

  for (element = 0; element < dim; element++) {
    uint32_t acc = 0;

    for (row = 0; row < n; row++) {
      int zeroed = zero != NULL && zero[row];
      uint32_t contribution = zeroed ? 0 : f32_canonical(rows[(size_t)row * dim + element]);

      if (pool == POOL_WSUM && !zeroed)
        contribution = emb_f32_mul(weights ? weights[row] : 0x3F800000u, contribution);

      if (row == 0)
        acc = contribution;
      else if (pool == POOL_MAX)
        acc = emb_f32_max(acc, contribution);
      else
        acc = emb_f32_add(acc, contribution);
    }

    if (pool == POOL_MEAN && n > 0)
      acc = emb_f32_mul(acc, recip);
    out[element] = acc;
  }
  return n == 0;
}

/* ARRAYS */
void emb_num_array(uint32_t op, const uint32_t *a, const uint32_t *b,
                   const uint32_t *c, uint32_t *out, uint64_t count)
{
  uint64_t k;

  for (k = 0; k < count; k++) {
    switch (op) {
    case EMB_NUM_ADD:
      out[k] = emb_f32_add(a[k], b[k]);
      break;
    case EMB_NUM_MUL:
      out[k] = emb_f32_mul(a[k], b[k]);
      break;
    case EMB_NUM_MAX:
      out[k] = emb_f32_max(a[k], b[k]);
      break;
    case EMB_NUM_F16_TO_F32:
      out[k] = emb_f16_to_f32((uint16_t)a[k]);
      break;
    case EMB_NUM_BF16_TO_F32:
      out[k] = emb_bf16_to_f32((uint16_t)a[k]);
      break;
    case EMB_NUM_F32_TO_F16:
      out[k] = emb_f32_to_f16(a[k]);
      break;
    case EMB_NUM_F32_TO_BF16:
      out[k] = emb_f32_to_bf16(a[k]);
      break;
    case EMB_NUM_DEQUANT:
      out[k] = emb_dequant(a[k], b[k], c[k]);
      break;
    case EMB_NUM_RECIP:
      out[k] = emb_recip_u32(a[k]);
      break;
    case EMB_NUM_RSQRT:
      out[k] = emb_rsqrt(a[k]);
      break;
    default:
      out[k] = 0;
      break;
    }
  }
}
