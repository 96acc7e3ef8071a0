/* Test inputs and a double-precision DFT for the Goertzel unit testbench */

#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SAMPLES_MAX 16384
#define FULL_SCALE_POS 8388607
#define FULL_SCALE_NEG (-8388608)

enum { KIND_TONE = 0, KIND_RANDOM = 1, KIND_WORST = 2, KIND_OFF_BIN = 3 };

static uint64_t draw_state;

static uint32_t draw(void) {
  draw_state = draw_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(draw_state >> 32);
}

static int clamp24(double v) {
  double r = nearbyint(v);
  if (r > FULL_SCALE_POS) return FULL_SCALE_POS;
  if (r < FULL_SCALE_NEG) return FULL_SCALE_NEG;
  return (int)r;
}

/* N samples of one kind. The worst kind drives the state of tone k to its
   bound: each sample has the sign of the filter tap it meets at the end. */
void tb_gz_samples(int kind, int log2n, int k, int seed, int *out) {
  int n_size = 1 << log2n;
  double w = 2.0 * M_PI * (double)k / (double)n_size;
  draw_state = (uint64_t)seed * 2654435761ULL + 12345u;
  for (int n = 0; n < n_size; n++) {
    switch (kind) {
      case KIND_TONE:
        out[n] = clamp24(FULL_SCALE_POS * cos(w * n + 0.3));
        break;
      case KIND_OFF_BIN:
        out[n] = clamp24(FULL_SCALE_POS * cos(2.0 * M_PI * ((double)k + 0.37) * n / n_size));
        break;
      case KIND_WORST:
        out[n] = (sin(w * (double)(n_size - n)) >= 0.0) ? FULL_SCALE_POS : FULL_SCALE_NEG;
        break;
      default:
        out[n] = (int)(draw() >> 8) - (1 << 23);
        break;
    }
  }
}

/* Nearest 36-fraction-bit cos and sin of 2 pi k / N */
void tb_gz_coef(int log2n, int k, long long *cos36, long long *sin36) {
  double w = 2.0 * M_PI * (double)k / (double)(1 << log2n);
  *cos36 = llround(ldexp(cos(w), 36));
  *sin36 = llround(ldexp(sin(w), 36));
}

/* X = sum x(n) exp(-j w n), and the bound the engine must meet */
void tb_gz_dft(int log2n, const int *samples, int k, double *re, double *im, double *tolerance) {
  int n_size = 1 << log2n;
  double w = 2.0 * M_PI * (double)k / (double)n_size;
  double sum_re = 0.0, sum_im = 0.0, sum_abs = 0.0;
  for (int n = 0; n < n_size; n++) {
    double phase = 2.0 * M_PI * (double)((long long)k * n % n_size) / (double)n_size;
    sum_re += samples[n] * cos(phase);
    sum_im -= samples[n] * sin(phase);
    sum_abs += fabs((double)samples[n]);
  }
  *re = sum_re;
  *im = sum_im;
  *tolerance = ldexp(sum_abs, -33) / (sin(w) * sin(w)) + 2.0 * n_size;
}

#ifdef __cplusplus
}
#endif
