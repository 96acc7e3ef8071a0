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

#ifdef __cplusplus
}
#endif
