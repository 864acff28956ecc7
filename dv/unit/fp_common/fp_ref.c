/* Floating-point reference model */

#include <float.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FP32_QNAN 0x7fc00000u
#define BF16_QNAN 0x7fc0u

/* Operation codes, in the order of fp_op_e in fp_tb_pkg */
enum {
  OP_ADD,
  OP_MUL,
  OP_BF16_MUL,
  OP_FP32_BF16_MUL,
  OP_MAX,
  OP_TO_BF16,
  OP_EXP2,
  OP_RECIP
};

/* Error returned when an exactly specified result is wrong */
#define ERR_WRONG 1.0e30

static float to_float(uint32_t bits) {
  float f;
  memcpy(&f, &bits, sizeof f);
  return f;
}

static uint32_t to_bits(float f) {
  uint32_t bits;
  memcpy(&bits, &f, sizeof bits);
  return bits;
}

static float bf16_to_float(uint32_t bits) { return to_float((bits & 0xffffu) << 16); }

/* Subnormal operands count as zero of the same sign */
static float flush(float f) {
  return fpclassify(f) == FP_SUBNORMAL ? copysignf(0.0f, f) : f;
}

/* Round an exact double to FP32, flushing values below the normal range to signed zero */
static uint32_t round_exact(double exact) {
  if (isnan(exact)) return FP32_QNAN;
  if (exact != 0.0 && fabs(exact) < FLT_MIN) return to_bits(copysignf(0.0f, (float)exact));
  return to_bits((float)exact);
}

static uint32_t ref_add(float a, float b) {
  volatile float sum;
  if (isnan(a) || isnan(b)) return FP32_QNAN;
  sum = a + b;
  if (isnan(sum)) return FP32_QNAN;
  return to_bits(flush(sum));
}

static uint32_t ref_mul(float a, float b) {
  if (isnan(a) || isnan(b)) return FP32_QNAN;
  /* Both significands have at most 24 bits, so the double product is exact */
  return round_exact((double)a * (double)b);
}

static uint32_t ref_max(float a, float b) {
  if (isnan(a) || isnan(b)) return FP32_QNAN;
  if (a == 0.0f && b == 0.0f) return (signbit(a) && signbit(b)) ? 0x80000000u : 0u;
  return to_bits(a > b ? a : b);
}

static uint32_t ref_to_bf16(float a) {
  int exponent;
  double scaled, rounded;
  uint32_t sign = signbit(a) ? 0x8000u : 0u;
  if (isnan(a)) return BF16_QNAN;
  if (isinf(a)) return sign | 0x7f80u;
  if (a == 0.0f) return sign;
  /* Keep 8 significant bits, ties to even in the default rounding mode */
  scaled = ldexp(frexp((double)a, &exponent), 8);
  rounded = ldexp(nearbyint(scaled), exponent - 8);
  if (fabs(rounded) >= 0x1p128) return sign | 0x7f80u;
  return to_bits((float)rounded) >> 16;
}

/* Results fixed by the number rules, which need no approximation */
static int exp2_special(float x, uint32_t *result) {
  if (isnan(x)) {
    *result = FP32_QNAN;
    return 1;
  }
  if (x < -126.0f) {
    *result = 0u;
    return 1;
  }
  if (x >= 128.0f) {
    *result = 0x7f800000u;
    return 1;
  }
  return 0;
}

static int recip_special(float x, uint32_t *result) {
  uint32_t sign = signbit(x) ? 0x80000000u : 0u;
  if (isnan(x)) {
    *result = FP32_QNAN;
    return 1;
  }
  if (x == 0.0f) {
    *result = sign | 0x7f800000u;
    return 1;
  }
  if (isinf(x) || fabsf(x) > 0x1p126f) {
    *result = sign;
    return 1;
  }
  return 0;
}

static double exact_result(int op, float x) {
  return op == OP_EXP2 ? exp2((double)x) : 1.0 / (double)x;
}

static int special_result(int op, float x, uint32_t *result) {
  return op == OP_EXP2 ? exp2_special(x, result) : recip_special(x, result);
}

uint32_t fp_ref_eval(int op, uint32_t a_bits, uint32_t b_bits) {
  float a = flush(to_float(a_bits));
  float b = flush(to_float(b_bits));
  uint32_t special;
  switch (op) {
    case OP_ADD:
      return ref_add(a, b);
    case OP_MUL:
      return ref_mul(a, b);
    case OP_BF16_MUL:
      return ref_mul(flush(bf16_to_float(a_bits)), flush(bf16_to_float(b_bits)));
    case OP_FP32_BF16_MUL:
      return ref_mul(a, flush(bf16_to_float(b_bits)));
    case OP_MAX:
      return ref_max(a, b);
    case OP_TO_BF16:
      return ref_to_bf16(a);
    case OP_EXP2:
    case OP_RECIP:
      if (special_result(op, a, &special)) return special;
      return to_bits((float)exact_result(op, a));
    default:
      return FP32_QNAN;
  }
}

/* Error of an approximate result in units in the last place of the exact value */
double fp_ref_ulp_error(int op, uint32_t x_bits, uint32_t got_bits) {
  float x = flush(to_float(x_bits));
  float got = to_float(got_bits);
  uint32_t special;
  double exact;
  if (special_result(op, x, &special)) return got_bits == special ? 0.0 : ERR_WRONG;
  if (fpclassify(got) != FP_NORMAL) return ERR_WRONG;
  exact = exact_result(op, x);
  return fabs((double)got - exact) / ldexp(1.0, ilogb(exact) - 23);
}

uint32_t fp_ref_from_real(double value) { return to_bits((float)value); }

double fp_ref_to_real(uint32_t bits) { return (double)to_float(bits); }

#ifdef __cplusplus
}
#endif
