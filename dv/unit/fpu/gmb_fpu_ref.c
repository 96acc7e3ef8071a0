/* IEEE binary32 reference for the solver's floating-point unit testbench.
 * The host's float arithmetic does the work; inputs and outputs are flushed
 * here so that subnormals behave as the solver specification says. */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Verilator builds this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

#define FP_SIGN_MASK 0x80000000u
#define FP_EXP_MASK 0x7F800000u
#define FP_FRAC_MASK 0x007FFFFFu
#define FP_QUIET_NAN 0x7FC00000u
#define TAP_MAX 131071
#define TAP_MIN (-131072)

static uint32_t flush(uint32_t bits)
{
    if ((bits & FP_EXP_MASK) == 0) {
        return bits & FP_SIGN_MASK;
    }
    return bits;
}

static float to_float(uint32_t bits)
{
    float value;
    bits = flush(bits);
    memcpy(&value, &bits, sizeof value);
    return value;
}

static uint32_t from_float(float value)
{
    uint32_t bits;
    if (isnan(value)) {
        return FP_QUIET_NAN;
    }
    memcpy(&bits, &value, sizeof bits);
    return flush(bits);
}

uint32_t fpu_ref_add(uint32_t a, uint32_t b)
{
    volatile float sum = to_float(a) + to_float(b);
    return from_float(sum);
}

uint32_t fpu_ref_mul(uint32_t a, uint32_t b)
{
    volatile float product = to_float(a) * to_float(b);
    return from_float(product);
}

uint32_t fpu_ref_div(uint32_t a, uint32_t b)
{
    volatile float quotient = to_float(a) / to_float(b);
    return from_float(quotient);
}

uint32_t fpu_ref_sqrt(uint32_t a)
{
    volatile float root = sqrtf(to_float(a));
    return from_float(root);
}

/* The word is rounded to binary32 once by the conversion; the scale is exact. */
uint32_t fpu_ref_from_int48(int64_t word, int32_t scale)
{
    volatile float value = (float)word;
    return from_float(ldexpf(value, -scale));
}

/* Double holds every scaled binary32 exactly, and nearbyint rounds to even. */
int32_t fpu_ref_to_int18(uint32_t a, int32_t scale)
{
    float value = to_float(a);
    double scaled;
    if (isnan(value)) {
        return 0;
    }
    if (isinf(value)) {
        return signbit(value) ? TAP_MIN : TAP_MAX;
    }
    scaled = nearbyint(ldexp((double)value, scale));
    if (scaled > TAP_MAX) {
        return TAP_MAX;
    }
    if (scaled < TAP_MIN) {
        return TAP_MIN;
    }
    return (int32_t)scaled;
}

/* Special cases that one operation reaches, as a bit mask. The tests are made
 * on the operands and on the host's unflushed result, never on the design. */
enum {
  CASE_NAN_IN = 1 << 0,
  CASE_INF_IN = 1 << 1,
  CASE_SUBNORMAL_IN = 1 << 2,
  CASE_SUBNORMAL_OUT = 1 << 3,
  CASE_TINY_KEPT = 1 << 4,
  CASE_OVERFLOW = 1 << 5,
  CASE_DIVIDE_BY_ZERO = 1 << 6,
  CASE_SQRT_NEGATIVE = 1 << 7,
  CASE_INVALID = 1 << 8,
  CASE_TIE = 1 << 9,
  CASE_CLAMP = 1 << 10
};

enum { OP_ADD = 0, OP_MUL = 1, OP_DIV = 2, OP_SQRT = 3 };

static int operand_cases(uint32_t bits)
{
  uint32_t exponent = bits & FP_EXP_MASK;
  uint32_t fraction = bits & FP_FRAC_MASK;
  if (exponent == FP_EXP_MASK) {
    return fraction ? CASE_NAN_IN : CASE_INF_IN;
  }
  return (exponent == 0 && fraction != 0) ? CASE_SUBNORMAL_IN : 0;
}

static int result_cases(double exact, float rounded, int inputs_finite)
{
  int cases = 0;
  if (isinf(rounded) && inputs_finite) {
    cases |= CASE_OVERFLOW;
  }
  if (rounded != 0.0f && fabsf(rounded) < 0x1p-126f) {
    cases |= CASE_SUBNORMAL_OUT;
  }
  if (fabs(exact) < 0x1p-126 && fabsf(rounded) == 0x1p-126f) {
    cases |= CASE_TINY_KEPT;
  }
  if (isnan(rounded) && !isnan(exact)) {
    cases |= CASE_INVALID;
  }
  return cases;
}

/* A tie is an exact result halfway between two binary32 neighbours. Double
 * holds every sum and product of two binary32 values that can be a tie. */
static int is_tie(double exact)
{
  float low;
  float high;
  if (!isfinite(exact) || exact == 0.0 || fabs(exact) >= 0x1p128) {
    return 0;
  }
  low = (float)exact;
  if ((double)low > exact) {
    low = nextafterf(low, -INFINITY);
  }
  high = nextafterf(low, INFINITY);
  return exact - (double)low == (double)high - exact;
}

int fpu_ref_cases(int op, uint32_t a, uint32_t b)
{
  float x = to_float(a);
  float y = to_float(b);
  int cases = operand_cases(a) | (op == OP_SQRT ? 0 : operand_cases(b));
  int finite = isfinite(x) && (op == OP_SQRT || isfinite(y));
  double exact;
  volatile float rounded;

  switch (op) {
    case OP_ADD:
      exact = (double)x + (double)y;
      rounded = x + y;
      if (isinf(x) && isinf(y) && signbit(x) != signbit(y)) {
        cases |= CASE_INVALID;
      }
      break;
    case OP_MUL:
      exact = (double)x * (double)y;
      rounded = x * y;
      if ((isinf(x) && y == 0.0f) || (isinf(y) && x == 0.0f)) {
        cases |= CASE_INVALID;
      }
      break;
    case OP_DIV:
      exact = (double)x / (double)y;
      rounded = x / y;
      if (y == 0.0f && x != 0.0f && !isnan(x)) {
        cases |= CASE_DIVIDE_BY_ZERO;
      }
      if ((x == 0.0f && y == 0.0f) || (isinf(x) && isinf(y))) {
        cases |= CASE_INVALID;
      }
      break;
    default:
      exact = sqrt((double)x);
      rounded = sqrtf(x);
      if (x < 0.0f) {
        cases |= CASE_SQRT_NEGATIVE;
      }
      break;
  }
  cases |= result_cases(exact, rounded, finite);
  if ((op == OP_ADD || op == OP_MUL) && is_tie(exact)) {
    cases |= CASE_TIE;
  }
  return cases;
}

int fpu_ref_from_int48_cases(int64_t word)
{
  return is_tie((double)word) ? CASE_TIE : 0;
}

int fpu_ref_to_int18_cases(uint32_t a, int32_t scale)
{
  float value = to_float(a);
  double scaled;
  int cases = operand_cases(a);
  if (!isfinite(value)) {
    return cases | (isinf(value) ? CASE_CLAMP : 0);
  }
  scaled = ldexp((double)value, scale);
  if (scaled - floor(scaled) == 0.5) {
    cases |= CASE_TIE;
  }
  if (nearbyint(scaled) > TAP_MAX || nearbyint(scaled) < TAP_MIN) {
    cases |= CASE_CLAMP;
  }
  return cases;
}

#ifdef __cplusplus
}
#endif
