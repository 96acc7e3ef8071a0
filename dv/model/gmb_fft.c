/* FFT engine model and the double-precision FFT shared by the channel and noise path */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_model_int.h"

/* Twiddles exp(-j 2 pi k / N_max) for k < N_max / 2
   We fill them from the first octant by symmetry, so the quarter and eighth
   points come out exact and the table stays symmetric to the last bit. */
static double twiddle_re[GMB_M_N_MAX / 2];
static double twiddle_im[GMB_M_N_MAX / 2];

static void twiddle_init(void) {
  static int ready;
  const int n = GMB_M_N_MAX;
  int k;

  if (ready) return;
  for (k = 0; k <= n / 8; k++) {
    double angle = 2.0 * GMB_PI * k / n;
    double c = cos(angle);
    double s = sin(angle);
    if (k == 0) {
      c = 1.0;
      s = 0.0;
    }
    if (k == n / 8) {
      c = sqrt(0.5);
      s = c;
    }
    /* k, N/4 - k, N/4 + k and N/2 - k */
    twiddle_re[k] = c;
    twiddle_im[k] = -s;
    twiddle_re[n / 4 - k] = s;
    twiddle_im[n / 4 - k] = -c;
    if (n / 4 + k < n / 2) {
      twiddle_re[n / 4 + k] = -s;
      twiddle_im[n / 4 + k] = -c;
    }
    if (k > 0) {
      twiddle_re[n / 2 - k] = -c;
      twiddle_im[n / 2 - k] = -s;
    }
  }
  ready = 1;
}

void gmb_fft_double(int log2n, const double *in_re, const double *in_im, double *out_re,
                    double *out_im, int inverse) {
  int n = 1 << log2n;
  int stride = GMB_M_N_MAX >> log2n;
  double scale = 1.0 / sqrt((double)n);
  int index;
  int span;

  twiddle_init();

  /* bit-reversed load */
  for (index = 0; index < n; index++) {
    int reversed = 0;
    int bit;
    for (bit = 0; bit < log2n; bit++) reversed |= ((index >> bit) & 1) << (log2n - 1 - bit);
    out_re[reversed] = in_re[index];
    out_im[reversed] = in_im ? in_im[index] : 0.0;
  }

  /* radix-2 butterflies */
  for (span = 1; span < n; span *= 2) {
    int step = stride * (n / (2 * span));
    int start;
    for (start = 0; start < n; start += 2 * span) {
      int k;
      for (k = 0; k < span; k++) {
        double wr = twiddle_re[k * step];
        double wi = inverse ? -twiddle_im[k * step] : twiddle_im[k * step];
        int top = start + k;
        int bottom = top + span;
        double tr = out_re[bottom] * wr - out_im[bottom] * wi;
        double ti = out_re[bottom] * wi + out_im[bottom] * wr;
        out_re[bottom] = out_re[top] - tr;
        out_im[bottom] = out_im[top] - ti;
        out_re[top] += tr;
        out_im[top] += ti;
      }
    }
  }

  for (index = 0; index < n; index++) {
    out_re[index] *= scale;
    out_im[index] *= scale;
  }
}

static int round_sat32(double value) {
  double rounded = round(value);
  if (rounded > 2147483647.0) return INT32_MAX;
  if (rounded < -2147483648.0) return INT32_MIN;
  return (int)rounded;
}

void gmb_fft_symbol(int log2n, const int *samples, int *re, int *im) {
  int n;
  int index;
  double *in;
  double *out_re;
  double *out_im;

  if (log2n < GMB_M_LOG2N_MIN || log2n > GMB_M_LOG2N_MAX) {
    printf("gmb_model: ERROR FFT of size 2^%d\n", log2n);
    gmb_m.errors++;
    return;
  }
  n = 1 << log2n;
  in = GMB_ALLOC(double, n);
  out_re = GMB_ALLOC(double, n);
  out_im = GMB_ALLOC(double, n);
  if (!in || !out_re || !out_im) abort();

  for (index = 0; index < n; index++) in[index] = samples[index];
  gmb_fft_double(log2n, in, NULL, out_re, out_im, 0);
  for (index = 0; index < n / 2; index++) {
    re[index] = round_sat32(out_re[index]);
    im[index] = round_sat32(out_im[index]);
  }
  free(in);
  free(out_re);
  free(out_im);
}
