/* Checks of the reference model's pieces against independent implementations */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"

static int failures;
static int spec_questions;
static uint64_t random_state = 12345;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static int random_range(int low, int high) {
  return low + (int)(next_random() % (uint64_t)(high - low + 1));
}

static void fail(const char *what) {
  failures++;
  printf("FAIL %s\n", what);
}

static uint64_t magnitude64(int64_t value) {
  return value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
}

/* FFT against a direct DFT in long double */
static void check_fft(void) {
  int log2n;

  for (log2n = GMB_M_LOG2N_MIN; log2n <= GMB_M_LOG2N_MAX; log2n++) {
    int n = 1 << log2n;
    int *samples = GMB_ALLOC(int, n);
    double *in = GMB_ALLOC(double, n);
    double *out_re = GMB_ALLOC(double, n);
    double *out_im = GMB_ALLOC(double, n);
    int *re = GMB_ALLOC(int, n / 2);
    int *im = GMB_ALLOC(int, n / 2);
    long double *table_c = (long double *)malloc(sizeof(long double) * (size_t)n);
    long double *table_s = (long double *)malloc(sizeof(long double) * (size_t)n);
    int bins = n <= 2048 ? n / 2 : 96;
    double worst = 0.0;
    int rounding_off = 0;
    int index;
    int bin;

    for (index = 0; index < n; index++) {
      samples[index] = random_range(-(1 << 23), (1 << 23) - 1);
      in[index] = samples[index];
      table_c[index] = cosl(2.0L * 3.141592653589793238462643383279503L * index / n);
      table_s[index] = sinl(2.0L * 3.141592653589793238462643383279503L * index / n);
    }
    gmb_fft_double(log2n, in, NULL, out_re, out_im, 0);
    gmb_fft_symbol(log2n, samples, re, im);

    for (bin = 0; bin < bins; bin++) {
      int k = n <= 2048 ? bin : (bin < 8 ? bin * (n / 16) : random_range(0, n / 2 - 1));
      long double sum_re = 0.0L;
      long double sum_im = 0.0L;
      long double scale = 1.0L / sqrtl((long double)n);
      double error;

      for (index = 0; index < n; index++) {
        int phase = (int)(((long)k * index) % n);
        sum_re += samples[index] * table_c[phase];
        sum_im -= samples[index] * table_s[phase];
      }
      sum_re *= scale;
      sum_im *= scale;
      error = fabs((double)(sum_re - out_re[k])) + fabs((double)(sum_im - out_im[k]));
      if (error > worst) worst = error;

      /* rounded output must match unless the exact value sits on a half */
      if (re[k] != (int)llroundl(sum_re) &&
          fabsl(sum_re - floorl(sum_re) - 0.5L) > 1e-6L)
        rounding_off++;
      if (im[k] != (int)llroundl(sum_im) &&
          fabsl(sum_im - floorl(sum_im) - 0.5L) > 1e-6L)
        rounding_off++;
    }
    printf("fft N=%5d: %d bins against the direct DFT, worst error %.3g, %d rounding mismatches\n",
           n, bins, worst, rounding_off);
    if (worst > 1e-4 || rounding_off) fail("FFT against direct DFT");

    free(samples);
    free(in);
    free(out_re);
    free(out_im);
    free(re);
    free(im);
    free(table_c);
    free(table_s);
  }
}

/* Slicer against a brute-force nearest point over the constellation */
static void slice_one(int bits, const int *xs, const int *ys, int count, int vr, int vi,
                      long *differ, long *ties, long *outside) {
  int dr;
  int di;
  double best = 1e300;
  double mine;
  int nearest = 0;
  int member = 0;
  int index;

  gmb_slice(vr, vi, bits, &dr, &di);
  for (index = 0; index < count; index++) {
    double er = vr - 1024.0 * xs[index];
    double ei = vi - 1024.0 * ys[index];
    double distance = er * er + ei * ei;
    if (distance < best) {
      best = distance;
      nearest = 1;
    } else if (distance == best) {
      nearest++;
    }
    if (xs[index] == dr && ys[index] == di) member = 1;
  }
  mine = (vr - 1024.0 * dr) * (vr - 1024.0 * dr) + (vi - 1024.0 * di) * (vi - 1024.0 * di);
  if (!member) {
    (*outside)++;
  } else if (mine > best) {
    if (*differ < 3)
      printf("slicer b=%d: Z=(%d, %d)/1024 sliced to (%d, %d), a nearer point exists\n", bits, vr,
             vi, dr, di);
    (*differ)++;
  } else if (nearest > 1) {
    (*ties)++;
  }
}

static void check_slicer(void) {
  static int xs[1 << 15];
  static int ys[1 << 15];
  /* bits, Z, decision: even integers round up, and a corner tie moves dr */
  static const int hand[][5] = {
      {1, 0, 0, 1, 1},          {1, -1, 0, -1, -1},      {2, 2048, -2048, 1, -1},
      {3, 3584, 0, 3, 1},       {4, -1, -1, -1, -1},     {4, 4096, 8192, 3, 3},
      {5, 5120, 5120, 3, 5},    {5, 5120, -6144, 3, -5}, {5, -6144, -5120, -5, -3},
      {7, 11264, 11264, 7, 11}, {4, -2048, 2047, -1, 1},
  };
  int bits;
  int case_index;

  for (case_index = 0; case_index < (int)(sizeof hand / sizeof hand[0]); case_index++) {
    int dr;
    int di;
    gmb_slice(hand[case_index][1], hand[case_index][2], hand[case_index][0], &dr, &di);
    if (dr != hand[case_index][3] || di != hand[case_index][4]) {
      printf("slicer b=%d: Z=(%d, %d)/1024 sliced to (%d, %d), the rule gives (%d, %d)\n",
             hand[case_index][0], hand[case_index][1], hand[case_index][2], dr, di,
             hand[case_index][3], hand[case_index][4]);
      fail("slicer hand cases");
    }
  }

  for (bits = 1; bits <= 15; bits++) {
    int count = gmb_constellation(bits, xs, ys);
    int reach = 0;
    long points = 0;
    long differ = 0;
    long ties = 0;
    long outside = 0;
    int index;
    int trial;

    if (count != 1 << bits) {
      printf("slicer b=%d: constellation has %d points\n", bits, count);
      fail("constellation size");
    }
    for (index = 0; index < count; index++) {
      if (abs(xs[index]) > reach) reach = abs(xs[index]);
      if (abs(ys[index]) > reach) reach = abs(ys[index]);
    }
    reach = (reach + 4) * 1024;
    if (reach > (1 << 19) - 1) reach = (1 << 19) - 1;

    /* a full grid for the small loadings */
    if (bits <= 8) {
      int step = reach / 200 | 1;
      int zr;
      int zi;
      for (zr = -reach; zr <= reach; zr += step)
        for (zi = -reach; zi <= reach; zi += step) {
          slice_one(bits, xs, ys, count, zr, zi, &differ, &ties, &outside);
          points++;
        }
    }

    /* random points, a third of them snapped to decision boundaries on an axis or both */
    for (trial = 0; trial < 30000; trial++) {
      int zr = random_range(-reach, reach);
      int zi = random_range(-reach, reach);
      if (trial % 3 == 1) zr = (zr / 2048) * 2048;
      if (trial % 3 == 2) {
        zr = (zr / 2048) * 2048;
        zi = (zi / 2048) * 2048;
      }
      if (trial % 7 == 0) zi = zr + random_range(-2, 2);
      slice_one(bits, xs, ys, count, zr, zi, &differ, &ties, &outside);
      points++;
    }
    printf("slicer b=%2d: %ld points, %ld outside the constellation, %ld not nearest, %ld ties\n",
           bits, points, outside, differ, ties);
    if (outside) fail("slicer decision outside the constellation");
    if (differ) spec_questions++;
  }
}

/* TEQ against a direct convolution */
static void check_teq(void) {
  int trial;
  int mismatches = 0;

  for (trial = 0; trial < 20000; trial++) {
    int taps[GMB_M_TEQ_TAPS];
    int delay[GMB_M_TEQ_TAPS];
    int shift = random_range(0, 31);
    int full = trial % 4 == 0;
    long double sum = 0.0L;
    long double rounded;
    int expected;
    int seen;
    int tap;

    for (tap = 0; tap < GMB_M_TEQ_TAPS; tap++) {
      taps[tap] = full ? (trial & 1 ? 131071 : -131072) : random_range(-131072, 131071);
      delay[tap] = full ? -32768 : random_range(-32768, 32767);
    }
    for (tap = GMB_M_TEQ_TAPS - 1; tap >= 0; tap--) sum += (long double)taps[tap] * delay[tap];
    rounded = shift ? floorl(sum / ldexpl(1.0L, shift) + 0.5L) : sum;
    if (rounded > 8388607.0L) rounded = 8388607.0L;
    if (rounded < -8388608.0L) rounded = -8388608.0L;
    expected = (int)rounded;
    seen = gmb_teq_out(taps, delay, shift, NULL);
    if (seen != expected) {
      if (mismatches < 3) printf("teq: shift %d gives %d, direct %d\n", shift, seen, expected);
      mismatches++;
    }
  }
  printf("teq: 20000 outputs against a direct convolution, %d mismatches\n", mismatches);
  if (mismatches) fail("TEQ against direct convolution");
}

/* FEQ data path against a long double formulation of the same steps */
static long double round_shift(long double value, int shift) {
  return shift ? floorl(value / ldexpl(1.0L, shift) + 0.5L) : value;
}

static long double clamp(long double value, int width) {
  long double high = ldexpl(1.0L, width - 1) - 1.0L;
  long double low = -ldexpl(1.0L, width - 1);
  return value > high ? high : (value < low ? low : value);
}

static void check_feq(void) {
  int trial;
  int mismatches = 0;

  for (trial = 0; trial < 200000; trial++) {
    int yr = (int)(next_random() >> 32) >> random_range(0, 20);
    int yi = (int)(next_random() >> 32) >> random_range(0, 20);
    int cr = random_range(-131072, 131071);
    int ci = random_range(-131072, 131071);
    int e = random_range(0, 63);
    int g = trial % 3 ? 65536 : random_range(-131072, 131071);
    uint32_t slope = trial % 5 ? (uint32_t)next_random() : 0u;
    int tone = random_range(0, GMB_TONES_MAX - 1);
    int bits = random_range(0, 15);
    long double ur = clamp(round_shift((long double)yr * cr - (long double)yi * ci, e), 24);
    long double ui = clamp(round_shift((long double)yr * ci + (long double)yi * cr, e), 24);
    long double vr = clamp(round_shift(ur * g, 16), 24);
    long double vi = clamp(round_shift(ui * g, 16), 24);
    unsigned long long product = ((unsigned long long)tone * slope) & 0xFFFFFFFFull;
    int phase = (int)(((product + (1ull << 19)) >> 20) % 4096);
    long double angle = 2.0L * 3.141592653589793238462643383279503L * phase / 4096.0L;
    long double c = roundl(65536.0L * cosl(angle));
    long double s = roundl(65536.0L * sinl(angle));
    long double zr = clamp(round_shift(vr * c + vi * s, 16), 20);
    long double zi = clamp(round_shift(vi * c - vr * s, 16), 20);
    int dr;
    int di;
    long double er;
    long double ei;
    int out[4];

    gmb_slice((int)zr, (int)zi, bits, &dr, &di);
    er = bits ? clamp(zr - 1024.0L * dr, 16) : 0.0L;
    ei = bits ? clamp(zi - 1024.0L * di, 16) : 0.0L;
    gmb_feq_tone(yr, yi, cr, ci, e, g, slope, tone, bits, &out[0], &out[1], &out[2], &out[3]);
    if (out[0] != (int)zr || out[1] != (int)zi || out[2] != (int)er || out[3] != (int)ei) {
      if (mismatches < 3)
        printf("feq: Y=(%d, %d) C=(%d, %d)>>%d g=%d gives (%d, %d, %d, %d), expected (%d, %d, "
               "%d, %d)\n",
               yr, yi, cr, ci, e, g, out[0], out[1], out[2], out[3], (int)zr, (int)zi, (int)er,
               (int)ei);
      mismatches++;
    }
  }
  printf("feq: 200000 tones against a long double formulation, %d mismatches\n", mismatches);
  if (mismatches) fail("FEQ data path");
}

/* Rotor table entries must not sit near a rounding tie */
static void check_rotor(void) {
  int index;
  int close = 0;
  int wrong = 0;

  for (index = 0; index < 4096; index++) {
    long double angle = 2.0L * 3.141592653589793238462643383279503L * index / 4096.0L;
    long double exact_c = 65536.0L * cosl(angle);
    long double exact_s = 65536.0L * sinl(angle);
    int c;
    int s;
    gmb_rotor(index, &c, &s);
    if (c != (int)roundl(exact_c) || s != (int)roundl(exact_s)) wrong++;
    if (fabsl(fabsl(exact_c - truncl(exact_c)) - 0.5L) < 1e-6L ||
        fabsl(fabsl(exact_s - truncl(exact_s)) - 0.5L) < 1e-6L)
      close++;
  }
  printf("rotor: 4096 entries, %d differ from long double, %d within 1e-6 of a tie\n", wrong,
         close);
  if (wrong) fail("rotor table");
}

/* Framer and TEQ end to end: the model's FFT-out symbols against a direct
   windowing of the filtered stream */
static void filter_from(const int *stream, int *filtered, const int *taps, int begin, int end,
                        int shift);

static int apb_write(int address, int data) { return gmb_m_apb(1, address, data, 0xF, 0, 0); }

static void check_framer(void) {
  const int log2n = GMB_M_LOG2N_MIN;
  const int n = 1 << log2n;
  const int ce = 40;
  const int offset = 7;
  enum { TOTAL = 2250 };
  static int stream[TOTAL];
  static int filtered[TOTAL];
  int taps[GMB_M_TEQ_TAPS];
  int start[8];
  int periods = 0;
  int position = 0;
  int index;
  int symbol;
  int mismatches = 0;
  int drops[GMB_M_LINES_MAX] = {0, 0, 0, 0};

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  for (index = 0; index < GMB_M_TEQ_TAPS; index++) {
    taps[index] = random_range(-131072, 131071);
    apb_write((int)(GMB_TEQ_BANK0 + 4u * (unsigned)index), taps[index]);
  }
  apb_write(GMB_TEQ, 12);
  apb_write(GMB_FRAME, (ce << 16) | log2n);
  apb_write(GMB_CTRL, 1);

  /* period starts: plain, slip, offset, stuff, plain */
  start[0] = 0;
  start[1] = start[0] + ce + n;
  start[2] = start[1] + ce + 1 + n;
  start[3] = start[2] + ce + offset + n;
  start[4] = start[3] + ce - 1 + n;
  for (index = 0; index < TOTAL; index++) stream[index] = random_range(-32768, 32767);

  for (index = 0; index < TOTAL; index += 2) {
    if (index / 2 == (start[1] - 100) / 2) apb_write(GMB_CMD, GMB_CMD_SLIP_MASK);
    if (index / 2 == (start[2] - 100) / 2) apb_write(GMB_OFFSET, offset);
    if (index / 2 == (start[3] - 100) / 2) apb_write(GMB_CMD, GMB_CMD_STUFF_MASK);
    gmb_m_afe_beat(0, stream[index] & 0xFFFF, stream[index + 1] & 0xFFFF);
  }

  /* independent filter: full convolution over the stream */
  for (index = 0; index < TOTAL; index++) {
    long double sum = 0.0L;
    int tap;
    for (tap = 0; tap < GMB_M_TEQ_TAPS && tap <= index; tap++)
      sum += (long double)taps[tap] * stream[index - tap];
    sum = floorl(sum / 4096.0L + 0.5L);
    filtered[index] = (int)clamp(sum, 24);
  }

  for (symbol = 0; symbol < 4; symbol++) {
    int discard = ce + (symbol == 1) + (symbol == 2 ? offset : 0) - (symbol == 3);
    int first = start[symbol] + discard;
    int tuser = (symbol << 5) | log2n;
    for (index = 0; index < n; index += 2) {
      int last = index + 2 == n;
      mismatches += gmb_m_fft_out_beat(0, tuser, filtered[first + index] & 0xFFFFFF,
                                       filtered[first + index + 1] & 0xFFFFFF, last);
    }
    periods++;
  }
  position = gmb_m_final(drops);
  printf("framer: %d symbols with slip, offset and stuff against direct windowing, %d "
         "mismatches, %d model errors\n",
         periods, mismatches, position);
  if (mismatches || position) fail("framer and TEQ end to end");
}

/* Training arithmetic: the worked example of the FEQ document, and the
   chain against the exact quotient in long double */
static void check_training_arith(void) {
  gmb_coef_t coef;
  int outcome;
  int index;
  int checked = 0;
  int worst_bits = 99;
  int wrong = 0;

  outcome = gmb_train_coef(16000, 0, 0, 2000, 4, 32768, &coef);
  if (outcome != 0 || coef.re != 0 || coef.im != (int64_t)65535 << 16 || coef.exp != 16) {
    printf("training example: outcome %d, C (%lld, %lld) >> 16, e %d\n", outcome,
           (long long)coef.re, (long long)coef.im, coef.exp);
    fail("training worked example");
  }
  for (index = 0; index < 256; index++) {
    long double exact = ldexpl(1.0L, 26) / (513 + 2 * index);
    if (gmb_train_seed(index) != (int)llroundl(exact) || gmb_train_seed(index) >= (1 << 17)) {
      printf("training seed %d: %d, 2^26 / (513 + 2i) = %.3Lf\n", index, gmb_train_seed(index),
             exact);
      fail("training seed table");
      break;
    }
  }

  for (index = 0; index < 200000; index++) {
    int sum_bits = random_range(1, 38);
    int64_t sr = (int64_t)(next_random() % ((uint64_t)1 << sum_bits)) - ((int64_t)1 << (sum_bits - 1));
    int64_t si = (int64_t)(next_random() % ((uint64_t)1 << sum_bits)) - ((int64_t)1 << (sum_bits - 1));
    int x_bits = random_range(1, 31);
    int xr = (int)((int64_t)(next_random() % ((uint64_t)1 << x_bits)) - ((int64_t)1 << (x_bits - 1)));
    int xi = (int)((int64_t)(next_random() % ((uint64_t)1 << x_bits)) - ((int64_t)1 << (x_bits - 1)));
    int log2_symbols = random_range(0, 7);
    int mantissa = random_range(0, 65535);
    int exponent = random_range(-32, 31);
    uint32_t scale = (uint32_t)mantissa | (((uint32_t)exponent & 63u) << 16);
    long double power = (long double)sr * sr + (long double)si * si;
    long double factor = ldexpl((long double)mantissa, exponent - 16 + log2_symbols);
    long double wanted_re;
    long double wanted_im;
    long double size;

    if (random_range(0, 99) == 0) si = sr = 0;
    if (random_range(0, 99) == 0) xr = xi = 0;
    power = (long double)sr * sr + (long double)si * si;
    outcome = gmb_train_coef(sr, si, xr, xi, log2_symbols, scale, &coef);
    if (power == 0.0L) {
      if (outcome != 1 || coef.re || coef.im || coef.exp) wrong++;
      continue;
    }
    wanted_re = factor * ((long double)xr * sr + (long double)xi * si) / power;
    wanted_im = factor * ((long double)xi * sr - (long double)xr * si) / power;
    size = sqrtl(wanted_re * wanted_re + wanted_im * wanted_im);
    if ((xr == 0 && xi == 0) || mantissa == 0) {
      if (outcome != 2 || coef.re || coef.im || coef.exp) wrong++;
      continue;
    }
    if (outcome == 1) {
      /* too large for any shift: the mantissa would need e below 0 */
      if (size < ldexpl(1.0L, 15)) {
        printf("training: zeroed as too large, |C| = %.3Lg\n", size);
        wrong++;
      }
      continue;
    }
    if (outcome == 2) {
      if (size > ldexpl(1.0L, 17 - GMB_COEF_EXP_MAX)) {
        printf("training: zeroed as too small, |C| = %.3Lg\n", size);
        wrong++;
      }
      continue;
    }
    {
      long double got_re = ldexpl((long double)(coef.re >> 16), -coef.exp);
      long double got_im = ldexpl((long double)(coef.im >> 16), -coef.exp);
      long double error = sqrtl((got_re - wanted_re) * (got_re - wanted_re) +
                                (got_im - wanted_im) * (got_im - wanted_im)) / size;
      int bits = error > 0.0L ? (int)floorl(-log2l(error)) : 64;
      uint64_t larger = magnitude64(coef.re >> 16) > magnitude64(coef.im >> 16)
                            ? magnitude64(coef.re >> 16)
                            : magnitude64(coef.im >> 16);
      if (bits < worst_bits) worst_bits = bits;
      if (bits < 12 || larger < (1u << 15) || larger > (1u << 16)) {
        if (wrong < 5)
          printf("training: S (%lld, %lld) X (%d, %d) A %d scale 0x%06x: C (%lld, %lld) e %d, "
                 "error 2^-%d\n",
                 (long long)sr, (long long)si, xr, xi, log2_symbols, scale,
                 (long long)(coef.re >> 16), (long long)(coef.im >> 16), coef.exp, bits);
        wrong++;
      }
      checked++;
    }
  }
  printf("training: %d initial coefficients against the exact quotient, worst error 2^-%d, %d "
         "wrong\n",
         checked, worst_bits, wrong);
  if (wrong) fail("training coefficients");
}

/* LMS: the update against mu C E conj(D) / 2^L in long double, and the
   renormalization range */
static void check_lms(void) {
  int index;
  int wrong = 0;

  for (index = 0; index < 200000; index++) {
    gmb_coef_t before;
    gmb_coef_t after;
    int bits = random_range(1, 15);
    int xs[1 << 15];
    int ys[1 << 15];
    int count = gmb_constellation(bits, xs, ys);
    int pick = random_range(0, count - 1);
    int dr = xs[pick];
    int di = ys[pick];
    int er = random_range(-32768, 32767) >> random_range(0, 14);
    int ei = random_range(-32768, 32767) >> random_range(0, 14);
    int step = random_range(0, 15);
    int size = gmb_bitlen((uint64_t)(dr * dr + di * di));
    long double cr;
    long double ci;
    long double pr = (long double)er * dr + (long double)ei * di;
    long double pi = (long double)ei * dr - (long double)er * di;
    long double scale = ldexpl(1.0L, 2 - step - size);
    long double want_re;
    long double want_im;
    long double got_re;
    long double got_im;
    int64_t mant_re;
    int64_t mant_im;
    uint64_t larger;

    before.re = (int64_t)random_range(-131072, 131071) * 65536 + random_range(0, 65535);
    before.im = (int64_t)random_range(-131072, 131071) * 65536 + random_range(0, 65535);
    before.exp = random_range(0, 63);
    after = before;
    gmb_lms_update(&after, er, ei, dr, di, step);

    /* mu C E conj(D) / 2^L with mu = 2^-(STEP + 4), in units of the extended mantissa */
    cr = (long double)(before.re >> 16);
    ci = (long double)(before.im >> 16);
    want_re = (long double)before.re - (cr * pr - ci * pi) * scale;
    want_im = (long double)before.im - (cr * pi + ci * pr) * scale;
    if (want_re > ldexpl(1.0L, 33) - 1) want_re = ldexpl(1.0L, 33) - 1;
    if (want_re < -ldexpl(1.0L, 33)) want_re = -ldexpl(1.0L, 33);
    if (want_im > ldexpl(1.0L, 33) - 1) want_im = ldexpl(1.0L, 33) - 1;
    if (want_im < -ldexpl(1.0L, 33)) want_im = -ldexpl(1.0L, 33);
    got_re = ldexpl((long double)after.re, before.exp - after.exp);
    got_im = ldexpl((long double)after.im, before.exp - after.exp);
    if (fabsl(got_re - want_re) > 2.5L || fabsl(got_im - want_im) > 2.5L) {
      if (wrong < 5)
        printf("lms: C (%lld, %lld) e %d, E (%d, %d), D (%d, %d), step %d: C' (%lld, %lld) e %d, "
               "wanted (%.1Lf, %.1Lf)\n",
               (long long)before.re, (long long)before.im, before.exp, er, ei, dr, di, step,
               (long long)after.re, (long long)after.im, after.exp, want_re, want_im);
      wrong++;
    }

    mant_re = after.re >> 16;
    mant_im = after.im >> 16;
    larger = magnitude64(mant_re) > magnitude64(mant_im) ? magnitude64(mant_re) : magnitude64(mant_im);
    if (after.exp < before.exp - 1 || after.exp > before.exp + 1) wrong++;
    if (after.exp < before.exp && larger >= (1u << 17)) wrong++;
    if (after.exp > before.exp && larger >= (1u << 15)) wrong++;
  }
  printf("lms: 200000 updates against the exact step, %d wrong\n", wrong);
  if (wrong) fail("LMS update");
}

/* Correlator: a job on a random stream against sums taken straight from the
   definitions, with the pass schedule worked out by hand */
static int64_t cor_shifted(int64_t product, int shift) {
  return (product + ((int64_t)1 << (shift - 1))) >> shift;
}

static void check_correlator(void) {
  const int n = 512;
  const int taps = 8;
  const int window = 50;
  const int delays = 8;
  const int lags = taps + window + delays - 2;
  const int delay0 = 5;
  const int shift = 3;
  const int total = 15 * n;
  /* first sample of each pass: ryy, c groups 0 and 1, rxx groups 0 and 1 */
  const int pass_start[5] = {2 * n, 5 * n, 8 * n, 11 * n, 13 * n};
  const int pass_length[5] = {2 * n, 2 * n, 2 * n, n, n};
  int *stream = GMB_ALLOC(int, total);
  int reference[512];
  int64_t expected[GMB_COR_WORDS];
  int mismatches = 0;
  int index;
  int pass;

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  for (index = 0; index < n; index += 2) {
    reference[index] = random_range(-32768, 32767);
    reference[index + 1] = random_range(-32768, 32767);
    apb_write((int)(GMB_REF + 2u * (unsigned)index),
              (int)(((uint32_t)reference[index] & 0xFFFFu) | ((uint32_t)reference[index + 1] << 16)));
  }
  apb_write(GMB_FRAME, 9);
  apb_write(GMB_COR_CFG0, taps | (window << 8) | (delays << 16));
  apb_write(GMB_COR_CFG1, delay0 | (1 << 16) | (shift << 24));
  apb_write(GMB_CTRL, 1);
  apb_write(GMB_COR_CMD, 1);
  for (index = 0; index < total; index++) stream[index] = random_range(-32768, 32767);
  for (index = 0; index < total; index += 2) {
    if (index == 3 * n) mismatches += gmb_m_apb(1, GMB_CMD, GMB_CMD_SLIP_MASK, 0xF, 0, 1);
    gmb_m_afe_beat(0, stream[index], stream[index + 1]);
  }

  memset(expected, 0, sizeof expected);
  for (pass = 0; pass < 5; pass++) {
    int first = pass_start[pass];
    int last = first + pass_length[pass];
    int k;
    int lag;
    for (k = first; k < last; k++) {
      int pos = k % n;
      if (pass == 0) {
        for (lag = 0; lag < taps; lag++)
          expected[GMB_COR_RYY_BASE + lag] += cor_shifted((int64_t)stream[k] * stream[k - lag], shift);
      } else if (pass <= 2) {
        int group = pass - 1;
        int offset = delay0 - taps + 40 * (group + 1);
        int x = reference[((pos - offset) % n + n) % n];
        for (lag = 40 * group; lag < 40 * group + 40 && lag < lags; lag++)
          expected[GMB_COR_C_BASE + lag] +=
              cor_shifted((int64_t)x * stream[k - (40 * group + 39 - lag)], shift);
      } else {
        int group = pass - 3;
        for (lag = 40 * group; lag < 40 * group + 40 && lag < window; lag++)
          expected[GMB_COR_RXX_BASE + lag] +=
              cor_shifted((int64_t)reference[pos] * reference[((k - lag) % n + n) % n], shift);
      }
    }
  }

  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, GMB_COR_STATUS, 0, 0xF, (int)GMB_COR_STATUS_DONE_MASK, 0);
  for (index = 0; index < GMB_COR_WORDS; index++) {
    mismatches += gmb_m_apb(0, (int)GMB_COR_WORD0(index), 0, 0xF, (int)(uint32_t)expected[index], 0);
    mismatches += gmb_m_apb(0, (int)GMB_COR_WORD1(index), 0, 0xF,
                            (int)(uint32_t)(expected[index] >> 32), 0);
  }
  printf("correlator: 350 words of a job against sums from the definitions, %d mismatches\n",
         mismatches);
  if (mismatches) fail("correlator sums");
  free(stream);
}

/* Whole chain on a clean loop: channel, framer, FFT engine and FEQ with the
   ideal coefficients must land every tone on its transmitted point */
static void long_double_tone(int yr, int yi, int cr, int ci, int e, int g, int bits, int *out) {
  long double ur = clamp(round_shift((long double)yr * cr - (long double)yi * ci, e), 24);
  long double ui = clamp(round_shift((long double)yr * ci + (long double)yi * cr, e), 24);
  long double vr = clamp(round_shift(ur * g, 16), 24);
  long double vi = clamp(round_shift(ui * g, 16), 24);
  int dr;
  int di;

  /* slope 0: the rotor passes the tone through */
  out[0] = (int)clamp(round_shift(vr * 65536.0L, 16), 20);
  out[1] = (int)clamp(round_shift(vi * 65536.0L, 16), 20);
  gmb_slice(out[0], out[1], bits, &dr, &di);
  out[2] = bits ? (int)clamp(out[0] - 1024.0L * dr, 16) : 0;
  out[3] = bits ? (int)clamp(out[1] - 1024.0L * di, 16) : 0;
  out[4] = dr;
  out[5] = di;
}

static void check_chain(int loop_id, int ce, const int *taps, int shift) {
  const int log2n = GMB_M_LOG2N_MIN;
  const int n = 1 << log2n;
  const int symbols = 6;
  const int period = n + ce;
  int coef[GMB_TONES_MAX][3];
  int bits[GMB_TONES_MAX];
  int *stream = GMB_ALLOC(int, symbols * period);
  int *filtered = GMB_ALLOC(int, symbols * period);
  int *window;
  int *re = GMB_ALLOC(int, n / 2);
  int *im = GMB_ALLOC(int, n / 2);
  int drops[GMB_M_LINES_MAX] = {0, 0, 0, 0};
  int mismatches = 0;
  int wrong_points = 0;
  int symbol;
  int index;
  int tone;
  int model_errors;
  double worst;

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  gmb_noise_reset();
  gmb_ch_config(0, log2n, ce, loop_id, 300.0, 7);
  for (index = 0; index < GMB_M_TEQ_TAPS; index++)
    apb_write((int)(GMB_TEQ_BANK0 + 4u * (unsigned)index), taps[index]);
  apb_write(GMB_TEQ, shift);
  apb_write(GMB_FRAME, (ce << 16) | log2n);
  apb_write((int)(GMB_FEQ_GAIN + 4u * 4u), 65536);
  for (index = 0; index < n / 16; index++) {
    uint32_t word = 0;
    int slot;
    for (slot = 0; slot < 8; slot++) {
      tone = 8 * index + slot;
      bits[tone] = (tone >= 1 && tone <= n / 2 - 2) ? 4 : 0;
      word |= (uint32_t)bits[tone] << (4 * slot);
    }
    apb_write((int)(GMB_LOAD_BANK0 + 4u * (unsigned)index), (int)word);
  }
  for (tone = 0; tone < n / 2; tone++) {
    gmb_ch_feq_coef(0, tone, taps, shift, &coef[tone][0], &coef[tone][1], &coef[tone][2]);
    apb_write((int)GMB_FCOEF_WORD0(tone), coef[tone][0]);
    apb_write((int)GMB_FCOEF_WORD1(tone),
              (int)(((uint32_t)coef[tone][1] & 0xFFFFFFu) | ((uint32_t)coef[tone][2] << 24)));
  }
  /* bank 1 unloads tone 10, swapped in from symbol 3 on */
  for (index = 0; index < n / 16; index++) {
    uint32_t word = 0;
    int slot;
    for (slot = 0; slot < 8; slot++) word |= (uint32_t)bits[8 * index + slot] << (4 * slot);
    if (index == 1) word &= ~(0xFu << 8);
    apb_write((int)(GMB_LOAD_BANK1 + 4u * (unsigned)index), (int)word);
  }
  apb_write(GMB_LOAD_SWAP, 3);
  apb_write(GMB_CTRL, 1);

  for (index = 0; index < symbols * period; index++) stream[index] = gmb_ch_next_sample(0);
  for (index = 0; index < symbols * period; index += 2)
    gmb_m_afe_beat(0, stream[index] & 0xFFFF, stream[index + 1] & 0xFFFF);
  filter_from(stream, filtered, taps, 0, symbols * period, shift);

  for (symbol = 0; symbol < symbols; symbol++) {
    int tuser = (symbol << 5) | log2n;
    if (symbol == 3) bits[10] = 0;

    window = filtered + symbol * period + ce;
    for (index = 0; index < n; index += 2)
      mismatches += gmb_m_fft_out_beat(0, tuser, window[index] & 0xFFFFFF,
                                       window[index + 1] & 0xFFFFFF, index + 2 == n);
    gmb_fft_symbol(log2n, window, re, im);
    for (tone = 0; tone < n / 2; tone++)
      gmb_m_fft_ret_beat(0, symbol, re[tone], im[tone], tone == n / 2 - 1);
    for (tone = 0; tone < n / 2; tone++) {
      int out[6];
      int x;
      int y;
      long_double_tone(re[tone], im[tone], coef[tone][0], coef[tone][1], coef[tone][2],
                       65536, bits[tone], out);
      mismatches += gmb_m_dmp_beat(0, bits[tone] | (tone << 5), out[0] & 0xFFFFF,
                                   out[1] & 0xFFFFF, out[2] & 0xFFFF, out[3] & 0xFFFF,
                                   tone == n / 2 - 1);
      if (bits[tone] && (gmb_ch_tx_point(0, symbol, tone, &x, &y) != 4 || x != out[4] ||
                         y != out[5]))
        wrong_points++;
    }
  }
  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, GMB_LINE_IRQ_STATUS, 0, 0xF,
                          GMB_LINE_IRQ_FRAME_APPLIED_MASK | GMB_LINE_IRQ_LOAD_SWAPPED_MASK, 0);
  mismatches += gmb_m_apb(0, GMB_STATUS, 0, 0xF, GMB_STATUS_ACTIVE_LOAD_BANK_MASK, 0);
  mismatches += gmb_m_apb(0, GMB_SEQ, 0, 0xF, symbols - 1, 0);
  model_errors = gmb_m_final(drops);
  worst = gmb_noise_worst_db(log2n);
  printf("chain: %d symbols through loop %d with a loading swap, %d mismatches, %d tones off "
         "their transmitted point, worst tone %.1f dB, %d model errors\n",
         symbols, loop_id, mismatches, wrong_points, worst, model_errors);
  /* The bound only shows that the noise path follows the chain. The three-tap
     TEQ is 12 dB down at the top tones, where its own output rounding comes to
     about 56 dB. */
  if (mismatches || wrong_points || model_errors || worst < 45.0 || worst > 900.0)
    fail("chain on a clean loop");
  free(stream);
  free(filtered);
  free(re);
  free(im);
}

/* Constant-power transmitter with a bit swap at symbol 3: tones go from 4 to
   6 bits and from 6 to 2 bits. With GAIN[b] = sqrt(E_b) x 2^14 every tone
   lands on its transmitted point before and after the swap. The old scale's
   gain on a tone swapped to 6 bits misses most points (7 + 7j arrives at
   about 3.4 + 3.4j), which shows the case is real. */
static int power_bits(int tone, int half, int swapped) {
  if (tone < 1 || tone > half - 2) return 0;
  if (tone % 3 == 0) return swapped ? 6 : 4;
  if (tone % 3 == 1) return swapped ? 2 : 6;
  return 4;
}

static void check_constant_power(void) {
  static const int identity[GMB_M_TEQ_TAPS] = {4096};
  const int log2n = GMB_M_LOG2N_MIN;
  const int n = 1 << log2n;
  const int ce = 40;
  const int shift = 12;
  const int symbols = 6;
  const int swap_symbol = 3;
  const int period = n + ce;
  int coef[GMB_TONES_MAX][3];
  int gain[16];
  int *stream = GMB_ALLOC(int, symbols * period);
  int *filtered = GMB_ALLOC(int, symbols * period);
  int *re = GMB_ALLOC(int, n / 2);
  int *im = GMB_ALLOC(int, n / 2);
  int drops[GMB_M_LINES_MAX] = {0, 0, 0, 0};
  int mismatches = 0;
  int wrong_points = 0;
  int old_scale_tones = 0;
  int old_scale_wrong = 0;
  int index;
  int tone;
  int symbol;
  int bank;
  int model_errors;

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  gmb_ch_config(0, log2n, ce, 1, 300.0, 11);
  gmb_ch_constant_power(0, 1);
  for (tone = 0; tone < n / 2; tone++) {
    gmb_ch_set_bits(0, tone, power_bits(tone, n / 2, 0));
    gmb_ch_stage_bits(0, tone, power_bits(tone, n / 2, 1));
  }
  gmb_ch_swap_at(0, swap_symbol);

  for (index = 0; index < GMB_M_TEQ_TAPS; index++)
    apb_write((int)(GMB_TEQ_BANK0 + 4u * (unsigned)index), identity[index]);
  apb_write(GMB_TEQ, shift);
  apb_write(GMB_FRAME, (ce << 16) | log2n);
  for (index = 0; index < 16; index++) {
    gain[index] = gmb_ch_power_gain(index);
    if (gain[index] < 0) gain[index] = 65536;
    apb_write((int)(GMB_FEQ_GAIN + 4u * (unsigned)index), gain[index]);
  }
  if (gmb_ch_power_gain(4) != 51811 || gmb_ch_power_gain(6) != 106180)
    fail("constant-power gains for 4 and 6 bits");
  for (bank = 0; bank < 2; bank++)
    for (index = 0; index < n / 16; index++) {
      uint32_t word = 0;
      int slot;
      for (slot = 0; slot < 8; slot++)
        word |= (uint32_t)power_bits(8 * index + slot, n / 2, bank) << (4 * slot);
      apb_write((int)(GMB_LOAD_BANK(bank) + 4u * (unsigned)index), (int)word);
    }
  for (tone = 0; tone < n / 2; tone++) {
    gmb_ch_feq_coef(0, tone, identity, shift, &coef[tone][0], &coef[tone][1], &coef[tone][2]);
    apb_write((int)GMB_FCOEF_WORD0(tone), coef[tone][0]);
    apb_write((int)GMB_FCOEF_WORD1(tone),
              (int)(((uint32_t)coef[tone][1] & 0xFFFFFFu) | ((uint32_t)coef[tone][2] << 24)));
  }
  apb_write(GMB_LOAD_SWAP, swap_symbol);
  apb_write(GMB_CTRL, 1);

  for (index = 0; index < symbols * period; index++) stream[index] = gmb_ch_next_sample(0);
  for (index = 0; index < symbols * period; index += 2)
    gmb_m_afe_beat(0, stream[index] & 0xFFFF, stream[index + 1] & 0xFFFF);
  filter_from(stream, filtered, identity, 0, symbols * period, shift);

  for (symbol = 0; symbol < symbols; symbol++) {
    int tuser = (symbol << 5) | log2n;
    int swapped = symbol >= swap_symbol;
    int *window = filtered + symbol * period + ce;

    for (index = 0; index < n; index += 2)
      mismatches += gmb_m_fft_out_beat(0, tuser, window[index] & 0xFFFFFF,
                                       window[index + 1] & 0xFFFFFF, index + 2 == n);
    gmb_fft_symbol(log2n, window, re, im);
    for (tone = 0; tone < n / 2; tone++)
      gmb_m_fft_ret_beat(0, symbol, re[tone], im[tone], tone == n / 2 - 1);
    for (tone = 0; tone < n / 2; tone++) {
      int bits = power_bits(tone, n / 2, swapped);
      int out[6];
      int x;
      int y;
      long_double_tone(re[tone], im[tone], coef[tone][0], coef[tone][1], coef[tone][2],
                       bits ? gain[bits] : 0, bits, out);
      mismatches += gmb_m_dmp_beat(0, bits | (tone << 5), out[0] & 0xFFFFF, out[1] & 0xFFFFF,
                                   out[2] & 0xFFFF, out[3] & 0xFFFF, tone == n / 2 - 1);
      if (bits && (gmb_ch_tx_point(0, symbol, tone, &x, &y) != bits || x != out[4] ||
                   y != out[5]))
        wrong_points++;

      /* the same tone with the gain of the loading it was trained at */
      if (swapped && bits == 6) {
        long_double_tone(re[tone], im[tone], coef[tone][0], coef[tone][1], coef[tone][2], gain[4],
                         bits, out);
        old_scale_tones++;
        if (x != out[4] || y != out[5]) old_scale_wrong++;
      }
    }
  }
  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, GMB_STATUS, 0, 0xF, GMB_STATUS_ACTIVE_LOAD_BANK_MASK, 0);
  model_errors = gmb_m_final(drops);
  printf("constant power: %d symbols with a 4-to-6 and 6-to-2 bit swap at symbol %d, %d "
         "mismatches, %d tones off their point, %d of %d swapped 6-bit tones off with the old "
         "gain, %d model errors\n",
         symbols, swap_symbol, mismatches, wrong_points, old_scale_wrong, old_scale_tones,
         model_errors);
  if (mismatches || wrong_points || model_errors || old_scale_tones == 0 ||
      2 * old_scale_wrong < old_scale_tones)
    fail("constant-power transmitter with a bit swap");
  free(stream);
  free(filtered);
  free(re);
  free(im);
}

/* Return-stream faults against outcomes worked out by hand from the framing rules:
   symbol 1 loses its TLAST and swallows symbol 2, symbol 3 ends at a quarter,
   and a symbol with an unknown tag arrives before symbol 4 */
static void send_tones(int tag, const int *re, const int *im, int count, int last) {
  int tone;
  for (tone = 0; tone < count; tone++)
    gmb_m_fft_ret_beat(0, tag, re[tone], im[tone], last && tone == count - 1);
}

static int expect_tones(const int *re, const int *im, int count, int short_symbol,
                        int coef[][3], const int *bits) {
  int mismatches = 0;
  int tone;
  for (tone = 0; tone < count; tone++) {
    int out[6];
    int last = tone == count - 1;
    long_double_tone(re[tone], im[tone], coef[tone][0], coef[tone][1], coef[tone][2],
                     65536, bits[tone], out);
    mismatches += gmb_m_dmp_beat(0, bits[tone] | ((short_symbol && last) << 4) | (tone << 5),
                                 out[0] & 0xFFFFF, out[1] & 0xFFFFF, out[2] & 0xFFFF,
                                 out[3] & 0xFFFF, last);
  }
  return mismatches;
}

static void check_framing(void) {
  const int log2n = GMB_M_LOG2N_MIN;
  const int n = 1 << log2n;
  const int ce = 40;
  const int symbols = 6;
  const int period = n + ce;
  int taps[GMB_M_TEQ_TAPS] = {0};
  static int coef[GMB_TONES_MAX][3];
  int bits[GMB_TONES_MAX];
  int *stream = GMB_ALLOC(int, symbols * period);
  int *re = GMB_ALLOC(int, symbols * n / 2);
  int *im = GMB_ALLOC(int, symbols * n / 2);
  int drops[GMB_M_LINES_MAX] = {0, 0, 0, 0};
  int mismatches = 0;
  int symbol;
  int index;
  int tone;
  int model_errors;
  const int base = (int)GMB_GLOBAL_BASE;

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  gmb_ch_config(0, log2n, ce, 3, 50.0, 9);
  taps[0] = 4096;
  apb_write((int)GMB_TEQ_BANK0, taps[0]);
  apb_write(GMB_TEQ, 12);
  apb_write(GMB_FRAME, (ce << 16) | log2n);
  apb_write((int)(GMB_FEQ_GAIN + 4u * 4u), 65536);
  for (index = 0; index < n / 16; index++) {
    uint32_t word = 0;
    int slot;
    for (slot = 0; slot < 8; slot++) {
      tone = 8 * index + slot;
      bits[tone] = (tone >= 1 && tone <= n / 2 - 2) ? 4 : 0;
      word |= (uint32_t)bits[tone] << (4 * slot);
    }
    apb_write((int)(GMB_LOAD_BANK0 + 4u * (unsigned)index), (int)word);
  }
  for (tone = 0; tone < n / 2; tone++) {
    gmb_ch_feq_coef(0, tone, taps, 12, &coef[tone][0], &coef[tone][1], &coef[tone][2]);
    apb_write((int)GMB_FCOEF_WORD0(tone), coef[tone][0]);
    apb_write((int)GMB_FCOEF_WORD1(tone),
              (int)(((uint32_t)coef[tone][1] & 0xFFFFFFu) | ((uint32_t)coef[tone][2] << 24)));
  }
  apb_write(GMB_CTRL, 1);

  for (index = 0; index < symbols * period; index++) stream[index] = gmb_ch_next_sample(0);
  for (index = 0; index < symbols * period; index += 2)
    gmb_m_afe_beat(0, stream[index] & 0xFFFF, stream[index + 1] & 0xFFFF);
  for (symbol = 0; symbol < symbols; symbol++) {
    const int *window = stream + symbol * period + ce;
    for (index = 0; index < n; index += 2)
      mismatches += gmb_m_fft_out_beat(0, (symbol << 5) | log2n, window[index] & 0xFFFFFF,
                                       window[index + 1] & 0xFFFFFF, index + 2 == n);
    gmb_fft_symbol(log2n, window, re + symbol * n / 2, im + symbol * n / 2);
  }

#define TONES(s) re + (s) * n / 2, im + (s) * n / 2
  send_tones(0, TONES(0), n / 2, 1);
  mismatches += expect_tones(TONES(0), n / 2, 0, coef, bits);

  send_tones(1, TONES(1), n / 2, 0);
  send_tones(2, TONES(2), n / 2, 1);
  mismatches += expect_tones(TONES(1), n / 2, 0, coef, bits);

  send_tones(3, TONES(3), n / 4, 1);
  mismatches += expect_tones(TONES(3), n / 4, 1, coef, bits);

  send_tones(100, TONES(4), n / 2, 1);

  send_tones(4, TONES(4), n / 2, 1);
  mismatches += expect_tones(TONES(4), n / 2, 0, coef, bits);
  send_tones(5, TONES(5), n / 2, 1);
  mismatches += expect_tones(TONES(5), n / 2, 0, coef, bits);
#undef TONES

  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, base + (int)GMB_DESC_SKIPPED_COUNT, 0, 0xF, 1, 0);
  mismatches += gmb_m_apb(0, base + (int)GMB_SYM_UNMATCHED_COUNT, 0, 0xF, 1, 0);
  mismatches += gmb_m_apb(0, base + (int)GMB_SYM_SHORT_COUNT, 0, 0xF, 1, 0);
  mismatches += gmb_m_apb(0, base + (int)GMB_SYM_LONG_COUNT, 0, 0xF, 1, 0);
  mismatches += gmb_m_apb(0, base + (int)GMB_REC_MISSING_COUNT, 0, 0xF, 0, 0);
  mismatches += gmb_m_apb(0, base + (int)GMB_GLOBAL_IRQ_STATUS, 0, 0xF, 0x1E, 0);
  mismatches += gmb_m_apb(0, (int)GMB_SENT_COUNT, 0, 0xF, symbols, 0);
  model_errors = gmb_m_final(drops);
  printf("framing: lost TLAST, short symbol and unknown tag, %d mismatches, %d model errors\n",
         mismatches, model_errors);
  if (mismatches || model_errors) fail("return-stream framing");
  free(stream);
  free(re);
  free(im);
}

/* Register map and refusals against values read off the register map by hand */
static int apb_disagreements;

static void expect_write(int address, int data, int strb, int error) {
  apb_disagreements += gmb_m_apb(1, address, data, strb, 0, error);
}

static void expect_read(int address, int data, int error) {
  apb_disagreements += gmb_m_apb(0, address, 0, 0xF, data, error);
}

static void check_registers(void) {
  const int global = (int)GMB_GLOBAL_BASE;
  int errors_before;

  /* CPE: identity, build, reset values and decoding */
  gmb_m_init(1, 14, 2);
  errors_before = (int)gmb_m.errors;
  gmb_m_quiescent(1);
  expect_read(global + GMB_ID, (int)0x474D4251, 0);
  expect_read(global + GMB_BUILD, 0x20E01, 0);
  expect_write(global + GMB_ID, 0, 0xF, 1);
  expect_read(GMB_FRAME, 14, 0);
  expect_read(GMB_STATUS, 0, 0);
  expect_read(GMB_SEQ, 0, 0);
  expect_read(0x04C, 0, 1);
  expect_read(0x002, 0, 1);
  expect_read(GMB_LINE_STRIDE + GMB_CTRL, 0, 1);
  expect_read(global + 0x038, 0, 1);
  expect_read(GMB_LOAD_BANK0 + 4 * 1023, 0, 0);
  expect_read(GMB_LOAD_BANK0 + 4 * 1024, 0, 1);
  expect_read(GMB_REF + 4 * 8191, 0, 0);
  expect_read(GMB_REF + 4 * 8192, 0, 0);
  expect_read(GMB_FCOEF + 4 * 16383, 0, 0);
  expect_read(GMB_FEQ_GAIN + 4 * 16, 0, 1);

  /* byte strobes and field masks */
  expect_write(global + GMB_SCRATCH, 0x12345678, 0xF, 0);
  expect_write(global + GMB_SCRATCH, (int)0xAABBCCDD, 0x5, 0);
  expect_read(global + GMB_SCRATCH, 0x12BB56DD, 0);
  expect_write(GMB_FRAME, (40 << 16) | 15, 0xF, 1);
  expect_write(GMB_FRAME, (40 << 16) | 8, 0xF, 1);
  expect_write(GMB_FRAME, (1281 << 16) | 9, 0xF, 1);
  expect_write(GMB_FRAME, (int)(0xF8000000u | (1280u << 16) | 9u), 0xF, 0);
  expect_read(GMB_FRAME, (1280 << 16) | 9, 0);
  expect_write(GMB_FRAME, 10, 0x1, 0);
  expect_read(GMB_FRAME, (1280 << 16) | 10, 0);
  expect_read(GMB_STATUS, GMB_STATUS_FRAME_PENDING_MASK, 0);
  expect_write(GMB_CMD, GMB_CMD_SLIP_MASK, 0x1, 1);
  expect_write(GMB_STATUS, 0, 0xF, 1);
  expect_write(GMB_CTRL, 0xFF, 0xF, 0);
  expect_read(GMB_CTRL, 7, 0);
  expect_write(GMB_CTRL, 0, 0xF, 0);
  expect_read(GMB_CMD, 0, 0);

  /* pending commands and their refusals */
  expect_write(GMB_CMD, GMB_CMD_SLIP_MASK | GMB_CMD_STUFF_MASK, 0xF, 1);
  expect_write(GMB_CMD, GMB_CMD_SLIP_MASK, 0xF, 0);
  expect_write(GMB_CMD, GMB_CMD_STUFF_MASK, 0xF, 1);
  expect_write(GMB_CMD, GMB_CMD_SLIP_MASK | GMB_CMD_BANK_SWITCH_MASK, 0xF, 1);
  expect_write(GMB_CMD, GMB_CMD_BANK_SWITCH_MASK, 0xF, 0);
  expect_write(GMB_CMD, GMB_CMD_BANK_SWITCH_MASK, 0xF, 1);
  expect_write(GMB_TEQ_BANK1, 5, 0xF, 1);
  expect_write(GMB_OFFSET, 3, 0xF, 0);
  expect_write(GMB_OFFSET, 3, 0xF, 1);
  expect_read(GMB_STATUS,
              GMB_STATUS_FRAME_PENDING_MASK | GMB_STATUS_SLIP_PENDING_MASK |
                  GMB_STATUS_BANK_PENDING_MASK | GMB_STATUS_OFFSET_PENDING_MASK,
              0);
  expect_write(GMB_LOAD_SWAP, 7, 0xF, 0);
  expect_write(GMB_LOAD_SWAP, 8, 0xF, 1);
  expect_read(GMB_LOAD_SWAP, 7, 0);
  expect_write(GMB_LOAD_BANK1, 0x11111111, 0xF, 1);
  expect_write(GMB_LOAD_BANK0, 0x11111111, 0xF, 0);

  /* soft reset drops the pending requests and bumps the generation */
  expect_write(GMB_CMD, GMB_CMD_SOFT_RESET_MASK | GMB_CMD_SLIP_MASK, 0xF, 0);
  expect_read(GMB_STATUS, GMB_STATUS_FRAME_PENDING_MASK | (1 << GMB_STATUS_GEN_SHIFT), 0);
  expect_write(GMB_LOAD_BANK1, 0x22222222, 0xF, 0);

  /* TEQ banks against the active bank of an enabled line */
  expect_write(GMB_TEQ_BANK0, 131071, 0xF, 0);
  expect_write(GMB_TEQ_BANK0, 131072, 0xF, 0);
  expect_read(GMB_TEQ_BANK0, -131072, 0);
  expect_write(GMB_TEQ_BANK0 + 4, -131072, 0xF, 0);
  expect_read(GMB_TEQ_BANK0 + 4, -131072, 0);
  expect_write(GMB_CTRL, 1, 0xF, 0);
  expect_write(GMB_TEQ_BANK0, 1, 0xF, 1);
  expect_write(GMB_TEQ_BANK1, 1, 0xF, 0);
  expect_write(GMB_LOAD_BANK0, 0, 0xF, 1);
  expect_write(GMB_LOAD_BANK1, 0, 0xF, 0);

  /* two-word coefficients, staging and snapshot */
  expect_write(GMB_FCOEF_WORD0(3), -5, 0xF, 0);
  expect_write(GMB_FCOEF_WORD1(3), (int)(0x00FFFFFFu | (17u << 24)), 0xF, 0);
  expect_write(GMB_FCOEF_WORD0(4), 1000, 0xF, 0);
  expect_write(GMB_FCOEF_WORD1(4), (int)(0x00020000u), 0xF, 0);
  expect_read(GMB_FCOEF_WORD0(4), 1000, 0);
  expect_read(GMB_FCOEF_WORD1(4), (int)0x00FE0000u, 0);
  expect_write(GMB_FCOEF_WORD1(4), (int)(0x40000000u), 0xF, 0);
  expect_write(GMB_FCOEF_WORD1(4), (int)(0x00000007u | (2u << 24)), 0xF, 0);
  expect_read(GMB_FCOEF_WORD0(3), -5, 0);
  expect_read(GMB_FCOEF_WORD1(3), (int)(0x00FFFFFFu | (17u << 24)), 0);
  expect_read(GMB_FCOEF_WORD1(4), (int)(0x00FFFFFFu | (17u << 24)), 0);
  expect_read(GMB_FCOEF_WORD0(4), 1000, 0);
  expect_read(GMB_FCOEF_WORD1(4), (int)(0x00000007u | (2u << 24)), 0);
  expect_write(GMB_FCOEF_WORD0(4), 1000, 0x7, 1);
  expect_write(GMB_CTRL, 3, 0xF, 0);
  expect_write(GMB_FCOEF_WORD0(5), 1, 0xF, 1);
  expect_write(GMB_CTRL, 1, 0xF, 0);

  /* reference send and its window */
  expect_write(GMB_REF, 0x00010002, 0xF, 0);
  expect_write(GMB_CMD, GMB_CMD_REF_SEND_MASK, 0xF, 0);
  expect_write(GMB_CMD, GMB_CMD_REF_SEND_MASK, 0xF, 1);
  expect_write(GMB_REF, 0, 0xF, 1);
  expect_read(GMB_REF, 0x00010002, 0);

  /* interrupt enables and W1C */
  expect_write(GMB_LINE_IRQ_ENABLE, -1, 0xF, 0);
  expect_read(GMB_LINE_IRQ_ENABLE, (int)GMB_LINE_IRQ_ALL_MASK, 0);
  expect_write(global + GMB_GLOBAL_IRQ_ENABLE, -1, 0xF, 0);
  expect_read(global + GMB_GLOBAL_IRQ_ENABLE, 0x3F, 0);
  expect_read(GMB_LINE_IRQ_STATUS, 0, 0);
  expect_read(global + GMB_IRQ_LINES, 0, 0);

  /* line card: four lines and half-size windows */
  gmb_m_init(4, 13, 1);
  gmb_m_quiescent(1);
  expect_read(global + GMB_BUILD, 0x10D04, 0);
  expect_read(3 * GMB_LINE_STRIDE + GMB_FRAME, 13, 0);
  expect_write(3 * GMB_LINE_STRIDE + GMB_FRAME, 14, 0xF, 1);
  expect_read(3 * GMB_LINE_STRIDE + GMB_LOAD_BANK1 + 4 * 511, 0, 0);
  expect_read(3 * GMB_LINE_STRIDE + GMB_LOAD_BANK1 + 4 * 512, 0, 1);
  expect_read(3 * GMB_LINE_STRIDE + GMB_REF + 4 * 4096, 0, 1);
  expect_read(3 * GMB_LINE_STRIDE + GMB_FCOEF + 4 * 8192, 0, 1);

  printf("registers: %d hand-checked accesses disagree with the model\n", apb_disagreements);
  if (apb_disagreements || gmb_m.errors != errors_before + apb_disagreements)
    fail("register map and refusals");
}

/* Reference symbol, soft reset and drop accounting: the reference goes out
   first, symbol 1 is never sent, the soft reset abandons symbol 2 and restarts
   the period and the TEQ history */
static void filter_from(const int *stream, int *filtered, const int *taps, int begin, int end,
                        int shift) {
  int index;
  for (index = begin; index < end; index++) {
    long double sum = 0.0L;
    int tap;
    for (tap = 0; tap < GMB_M_TEQ_TAPS && index - tap >= begin; tap++)
      sum += (long double)taps[tap] * stream[index - tap];
    filtered[index] = (int)clamp(round_shift(sum, shift), 24);
  }
}

static int send_window(int tag, const int *samples, int n) {
  int mismatches = 0;
  int index;
  for (index = 0; index < n; index += 2)
    mismatches += gmb_m_fft_out_beat(0, (tag << 5) | GMB_M_LOG2N_MIN, samples[index] & 0xFFFFFF,
                                     samples[index + 1] & 0xFFFFFF, index + 2 == n);
  return mismatches;
}

static void check_soft_reset(void) {
  const int n = 1 << GMB_M_LOG2N_MIN;
  const int ce = 8;
  const int period = n + ce;
  const int reset_at = 2 * period + 200;
  const int total = reset_at + 2 * period + 10;
  int *stream = GMB_ALLOC(int, total);
  int *filtered = GMB_ALLOC(int, total);
  int *reference = GMB_ALLOC(int, n);
  int taps[GMB_M_TEQ_TAPS];
  int drops[GMB_M_LINES_MAX] = {2, 0, 0, 0};
  int mismatches = 0;
  int index;
  int model_errors;

  gmb_m_init(1, GMB_M_LOG2N_MAX, 2);
  for (index = 0; index < GMB_M_TEQ_TAPS; index++) {
    taps[index] = random_range(-131072, 131071);
    apb_write((int)(GMB_TEQ_BANK0 + 4u * (unsigned)index), taps[index]);
  }
  apb_write(GMB_TEQ, 14);
  apb_write(GMB_FRAME, (ce << 16) | GMB_M_LOG2N_MIN);
  for (index = 0; index < n; index += 2) {
    reference[index] = random_range(-32768, 32767);
    reference[index + 1] = random_range(-32768, 32767);
    apb_write((int)(GMB_REF + 2u * (unsigned)index),
              (int)(((uint32_t)reference[index] & 0xFFFFu) | ((uint32_t)reference[index + 1] << 16)));
  }
  apb_write(GMB_CTRL, 1);

  for (index = 0; index < total; index++) stream[index] = random_range(-32768, 32767);
  for (index = 0; index < total; index += 2) {
    if (index == 100) apb_write(GMB_CMD, GMB_CMD_REF_SEND_MASK);
    if (index == reset_at) apb_write(GMB_CMD, GMB_CMD_SOFT_RESET_MASK);
    gmb_m_afe_beat(0, stream[index] & 0xFFFF, stream[index + 1] & 0xFFFF);
  }
  filter_from(stream, filtered, taps, 0, reset_at, 14);
  filter_from(stream, filtered, taps, reset_at, total, 14);

  for (index = 0; index < n; index++) reference[index] *= 256;
  mismatches += send_window((1 << 20) | 0, reference, n);
  mismatches += send_window(0, filtered + ce, n);
  mismatches += send_window((1 << 16) | 3, filtered + reset_at + ce, n);
  mismatches += send_window((1 << 16) | 4, filtered + reset_at + period + ce, n);

  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, GMB_SEQ, 0, 0xF, (1 << 16) | 5, 0);
  mismatches += gmb_m_apb(0, GMB_STATUS, 0, 0xF, 1 << GMB_STATUS_GEN_SHIFT, 0);
  mismatches += gmb_m_apb(0, GMB_DROP_COUNT, 0, 0xF, 2, 0);
  mismatches += gmb_m_apb(0, GMB_SENT_COUNT, 0, 0xF, 3, 0);
  mismatches += gmb_m_apb(0, GMB_LINE_IRQ_STATUS, 0, 0xF,
                          GMB_LINE_IRQ_SYM_DROP_MASK | GMB_LINE_IRQ_REF_SENT_MASK |
                              GMB_LINE_IRQ_FRAME_APPLIED_MASK,
                          0);
  apb_write(GMB_LINE_IRQ_STATUS, GMB_LINE_IRQ_SYM_DROP_MASK);
  mismatches += gmb_m_apb(0, GMB_LINE_IRQ_STATUS, 0, 0xF,
                          GMB_LINE_IRQ_REF_SENT_MASK | GMB_LINE_IRQ_FRAME_APPLIED_MASK, 0);
  model_errors = gmb_m_final(drops);
  printf("soft reset: reference, flushed and abandoned symbols, restarted TEQ history, %d "
         "mismatches, %d model errors\n",
         mismatches, model_errors);
  if (mismatches || model_errors) fail("soft reset and reference symbol");
  free(stream);
  free(filtered);
  free(reference);
}

/* Line card: two lines at different sizes share the AFE port, lines 1 and 3
   are disabled, one symbol of line 2 never appears and both lines stop inside
   a symbol */
static int send_line(int line, int seq, int log2n, const int *samples) {
  int n = 1 << log2n;
  int mismatches = 0;
  int index;
  for (index = 0; index < n; index += 2)
    mismatches += gmb_m_fft_out_beat(line, (seq << 5) | log2n, samples[index] & 0xFFFFFF,
                                     samples[index + 1] & 0xFFFFFF, index + 2 == n);
  return mismatches;
}

static void check_line_card(void) {
  const int total = 3 * 1044 + 100;
  int *stream[GMB_M_LINES_MAX];
  int drops[GMB_M_LINES_MAX] = {0, 0, 1, 0};
  int mismatches = 0;
  int index;
  int line;
  int model_errors;
  const int stride = (int)GMB_LINE_STRIDE;

  gmb_m_init(4, 13, 1);
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    stream[line] = GMB_ALLOC(int, total);
    for (index = 0; index < total; index++) stream[line][index] = random_range(-32768, 32767);
  }
  apb_write(0 * stride + GMB_TEQ_BANK0, 1);
  apb_write(2 * stride + GMB_TEQ_BANK0, 1);
  apb_write(0 * stride + GMB_FRAME, (10 << 16) | 9);
  apb_write(2 * stride + GMB_FRAME, (20 << 16) | 10);
  apb_write(0 * stride + GMB_CTRL, 1);
  apb_write(2 * stride + GMB_CTRL, 1);

  for (index = 0; index < total; index++)
    for (line = 0; line < GMB_M_LINES_MAX; line++) gmb_m_afe_beat(line, stream[line][index], 0);

  mismatches += send_line(2, 0, 10, stream[2] + 20);
  mismatches += send_line(0, 0, 9, stream[0] + 10);
  mismatches += send_line(0, 1, 9, stream[0] + 522 + 10);
  mismatches += send_line(0, 2, 9, stream[0] + 2 * 522 + 10);
  mismatches += send_line(2, 2, 10, stream[2] + 2 * 1044 + 20);
  mismatches += send_line(0, 3, 9, stream[0] + 3 * 522 + 10);
  mismatches += send_line(0, 4, 9, stream[0] + 4 * 522 + 10);
  mismatches += send_line(0, 5, 9, stream[0] + 5 * 522 + 10);

  gmb_m_quiescent(1);
  mismatches += gmb_m_apb(0, 0 * stride + GMB_DROP_COUNT, 0, 0xF, 0, 0);
  mismatches += gmb_m_apb(0, 2 * stride + GMB_DROP_COUNT, 0, 0xF, 1, 0);
  mismatches += gmb_m_apb(0, 0 * stride + GMB_SENT_COUNT, 0, 0xF, 6, 0);
  mismatches += gmb_m_apb(0, 2 * stride + GMB_SENT_COUNT, 0, 0xF, 2, 0);
  mismatches += gmb_m_apb(0, 1 * stride + GMB_SEQ, 0, 0xF, 0, 0);
  mismatches += gmb_m_apb(0, 2 * stride + GMB_SEQ, 0, 0xF, 3, 0);
  mismatches += gmb_m_apb(0, 2 * stride + GMB_LINE_IRQ_STATUS, 0, 0xF,
                          GMB_LINE_IRQ_SYM_DROP_MASK | GMB_LINE_IRQ_FRAME_APPLIED_MASK, 0);
  apb_write(2 * stride + GMB_LINE_IRQ_ENABLE, GMB_LINE_IRQ_SYM_DROP_MASK);
  mismatches += gmb_m_apb(0, (int)GMB_GLOBAL_BASE + GMB_IRQ_LINES, 0, 0xF, 4, 0);
  model_errors = gmb_m_final(drops);
  printf("line card: two lines at N = 512 and 1,024 with a lost symbol, %d mismatches, %d model "
         "errors\n",
         mismatches, model_errors);
  if (mismatches || model_errors) fail("line card");
  for (line = 0; line < GMB_M_LINES_MAX; line++) free(stream[line]);
}

/* Register header table against the header file */
static void check_header(const char *root) {
  char path[512];
  char line[512];
  FILE *file;
  int checked = 0;

  snprintf(path, sizeof path, "%s/sw/gmb_regs.h", root);
  file = fopen(path, "r");
  if (!file) {
    printf("header: cannot open %s\n", path);
    fail("register header");
    return;
  }
  while (fgets(line, sizeof line, file)) {
    char name[128];
    char value[128];
    if (sscanf(line, "#define %127s %127s", name, value) != 2) continue;
    if (strchr(name, '(') || strcmp(name, "GMB_LINES") == 0 || strcmp(name, "GMB_LOG2N_MAX") == 0)
      continue;
    if (value[0] < '0' || value[0] > '9') continue;
    if ((unsigned)gmb_hdr(name) != (unsigned)strtoul(value, NULL, 0)) {
      printf("header: %s is %s in the header, %d in the model\n", name, value, gmb_hdr(name));
      fail("register header table");
    }
    checked++;
  }
  fclose(file);
  printf("header: %d constants match\n", checked);
}

int main(int argc, char **argv) {
  const char *root = argc > 1 ? argv[1] : ".";

  check_fft();
  check_slicer();
  check_teq();
  check_feq();
  check_rotor();
  check_registers();
  check_framer();
  {
    static const int identity[GMB_M_TEQ_TAPS] = {4096};
    static const int three_taps[GMB_M_TEQ_TAPS] = {4096, 2048, -1024};
    check_chain(1, 40, identity, 12);
    check_chain(3, 300, three_taps, 12);
  }
  check_constant_power();
  check_framing();
  check_training_arith();
  check_lms();
  check_correlator();
  check_soft_reset();
  check_line_card();
  check_header(root);

  if (spec_questions) printf("slicer: %d loadings where the rule is not the nearest point\n", spec_questions);
  if (failures) {
    printf("SELFTEST FAILED (%d)\n", failures);
    return 1;
  }
  printf("SELFTEST PASSED\n");
  return 0;
}
