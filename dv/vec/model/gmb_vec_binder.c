/* Four-line binder, CPE receivers and the double-precision zero-forcing references */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "gmb_vec_model_int.h"

#define PI 3.14159265358979323846

typedef struct {
  double re;
  double im;
} complex_t;

static int binder_log2n = 13;
static uint64_t binder_seed = 1;
static double noise_level;
static complex_t gain[2][GMB_VEC_TONES_MAX][GMB_VEC_LINES][GMB_VEC_LINES];
static uint8_t pattern[2][GMB_VEC_TONES_MAX];
static int pilot_rows[GMB_VEC_LINES] = {0, 1, 2, 3};
static int pilot_log2[2] = {2, 2};
static int scale_log2[2] = {20, 12};

static int sent_seq[GMB_VEC_LINES];
static int sent_valid[GMB_VEC_LINES];
static int sent_re[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
static int sent_im[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
static complex_t received[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
static int error_re[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
static int error_im[GMB_VEC_LINES][GMB_VEC_TONES_MAX];

/* Counter-based random numbers, so every symbol can be made on its own */
static uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

static uint64_t draw(uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  return mix(mix(mix(mix(binder_seed) ^ a) ^ b) ^ c) ^ d;
}

static double uniform(uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  return (double)(draw(a, b, c, d) >> 11) / 9007199254740992.0;
}

static double gaussian(uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  double u = uniform(a, b, c, d * 2 + 1);
  double v = uniform(a, b, c, d * 2 + 2);
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(2.0 * PI * v);
}

static complex_t cmul(complex_t a, complex_t b) {
  complex_t r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return r;
}

static complex_t cdiv(complex_t a, complex_t b) {
  double power = b.re * b.re + b.im * b.im;
  complex_t r = {(a.re * b.re + a.im * b.im) / power, (a.im * b.re - a.re * b.im) / power};
  return r;
}

static int tones_of(void) { return 1 << (binder_log2n - 1); }

/* Channel: cable loss grows with the square root of frequency, FEXT with frequency */
void gmb_vec_ch_config(int log2n, int seed, double noise_db, double fext_db) {
  double length[GMB_VEC_LINES];
  double coupling[GMB_VEC_LINES][GMB_VEC_LINES];
  double delay[GMB_VEC_LINES];
  int dir;
  int tone;
  int i;
  int j;

  binder_log2n = log2n < 9 ? 9 : (log2n > 13 ? 13 : log2n);
  binder_seed = (uint64_t)(unsigned)seed * 0x100000001B3ull + 7;
  noise_level = pow(10.0, noise_db / 20.0);
  memset(sent_valid, 0, sizeof sent_valid);

  for (dir = 0; dir < 2; dir++) {
    for (i = 0; i < GMB_VEC_LINES; i++) {
      length[i] = 0.3 + 0.7 * uniform(1, dir, i, 0);
      delay[i] = 0.5 + uniform(2, dir, i, 0);
      for (j = 0; j < GMB_VEC_LINES; j++)
        coupling[i][j] = pow(10.0, fext_db / 20.0) * (0.5 + uniform(3, dir, i, j));
    }
    for (tone = 0; tone < GMB_VEC_TONES_MAX; tone++) {
      double frequency = (tone + 1.0) / GMB_VEC_TONES_MAX;
      pattern[dir][tone] = (uint8_t)(draw(4, dir, tone, 0) & 0xFF);
      for (i = 0; i < GMB_VEC_LINES; i++) {
        for (j = 0; j < GMB_VEC_LINES; j++) {
          double loss_db = 40.0 * length[j] * sqrt(frequency);
          double magnitude = pow(10.0, -loss_db / 20.0);
          double phase = -2.0 * PI * delay[j] * tone / 64.0;
          if (i != j) {
            magnitude *= coupling[i][j] * frequency;
            phase = 2.0 * PI * uniform(5, dir, tone, (uint64_t)(i * 4 + j));
          }
          gain[dir][tone][i][j].re = magnitude * cos(phase);
          gain[dir][tone][i][j].im = magnitude * sin(phase);
        }
      }
    }
  }
}

void gmb_vec_ch_sync_config(int dir, int log2_length, int us_scale_log2, int ds_scale_log2) {
  pilot_log2[dir & 1] = log2_length;
  scale_log2[0] = us_scale_log2;
  scale_log2[1] = ds_scale_log2;
}

int gmb_vec_ch_pattern(int dir, int tone) { return pattern[dir & 1][tone & 0xFFF]; }

/* Walsh-Hadamard rows, orthogonal over any length from 4 */
static int pilot_bit(int line, int entry) {
  return __builtin_popcount((unsigned)(entry & pilot_rows[line & 3])) & 1;
}

int gmb_vec_ch_pilot_word(int dir, int line, int word) {
  int bit;
  unsigned value = 0;
  (void)dir;
  for (bit = 0; bit < 32; bit++)
    if (pilot_bit(line, 32 * (word & 7) + bit)) value |= 1u << bit;
  return (int)value;
}

void gmb_vec_ch_gain(int dir, int tone, int row_line, int column_line, double *re, double *im) {
  complex_t value = gain[dir & 1][tone & 0xFFF][row_line & 3][column_line & 3];
  *re = value.re;
  *im = value.im;
}

/* Unit transmit point of a line: a sync point for count >= 0, else 4-QAM data */
static void unit_point(int dir, int line, int seq, int count, int tone, int *x_re, int *x_im) {
  if (count >= 0) {
    int entry = count & ((1 << pilot_log2[dir]) - 1);
    int sign = pilot_bit(line, entry) ? -1 : 1;
    int byte = pattern[dir][tone];
    *x_re = ((byte >> (2 * line)) & 1) ? -sign : sign;
    *x_im = ((byte >> (2 * line + 1)) & 1) ? -sign : sign;
  } else {
    uint64_t bits = draw(6, (uint64_t)dir * 4 + (uint64_t)line, (uint64_t)seq, (uint64_t)tone);
    *x_re = (bits & 1) ? -1 : 1;
    *x_im = (bits & 2) ? -1 : 1;
  }
}

static int round_sat(double value, int width) {
  double high = ldexp(1.0, width - 1) - 1.0;
  double low = -ldexp(1.0, width - 1);
  double rounded = floor(value + 0.5);
  return (int)(rounded > high ? high : (rounded < low ? low : rounded));
}

/* Upstream: line receives every line's CPE through the binder */
void gmb_vec_ch_us_symbol(int line, int seq, int count, int *re, int *im) {
  double amplitude = ldexp(1.0, scale_log2[0]);
  int tone;
  int column;
  line &= 3;
  for (tone = 0; tone < tones_of(); tone++) {
    complex_t sum = {0.0, 0.0};
    for (column = 0; column < GMB_VEC_LINES; column++) {
      int x_re;
      int x_im;
      complex_t point;
      unit_point(0, column, seq, count, tone, &x_re, &x_im);
      point.re = x_re * amplitude;
      point.im = x_im * amplitude;
      sum.re += cmul(gain[0][tone][line][column], point).re;
      sum.im += cmul(gain[0][tone][line][column], point).im;
    }
    sum.re += noise_level * amplitude * gaussian(7, (uint64_t)line, (uint64_t)seq, (uint64_t)tone);
    sum.im += noise_level * amplitude * gaussian(8, (uint64_t)line, (uint64_t)seq, (uint64_t)tone);
    re[tone] = round_sat(sum.re, 32);
    im[tone] = round_sat(sum.im, 32);
  }
  for (; tone < GMB_VEC_TONES_MAX; tone++) re[tone] = im[tone] = 0;
}

/* Downstream mapper points */
void gmb_vec_ch_ds_symbol(int line, int seq, int count, int *re, int *im) {
  int amplitude = 1 << scale_log2[1];
  int tone;
  for (tone = 0; tone < tones_of(); tone++) {
    int x_re;
    int x_im;
    unit_point(1, line & 3, seq, count, tone, &x_re, &x_im);
    re[tone] = round_sat((double)x_re * amplitude, 16);
    im[tone] = round_sat((double)x_im * amplitude, 16);
  }
  for (; tone < GMB_VEC_TONES_MAX; tone++) re[tone] = im[tone] = 0;
}

void gmb_vec_ch_ds_output(int line, int seq, const int *re, const int *im) {
  line &= 3;
  memcpy(sent_re[line], re, sizeof sent_re[line]);
  memcpy(sent_im[line], im, sizeof sent_im[line]);
  sent_seq[line] = seq;
  sent_valid[line] = 1;
}

/* CPE receivers: binder, noise, FEQ on the direct path, error against the sync point */
int gmb_vec_ch_ds_receive(int mask, int seq, int count) {
  double amplitude = ldexp(1.0, scale_log2[1]);
  int line;
  int lines = 0;
  for (line = 0; line < GMB_VEC_LINES; line++) {
    int tone;
    if (!((mask >> line) & 1)) continue;
    lines++;
    for (tone = 0; tone < tones_of(); tone++) {
      complex_t sum = {0.0, 0.0};
      complex_t normalized;
      int column;
      int x_re;
      int x_im;
      for (column = 0; column < GMB_VEC_LINES; column++) {
        complex_t point;
        if (!sent_valid[column] || sent_seq[column] != seq) continue;
        point.re = sent_re[column][tone];
        point.im = sent_im[column][tone];
        sum.re += cmul(gain[1][tone][line][column], point).re;
        sum.im += cmul(gain[1][tone][line][column], point).im;
      }
      {
        double direct = sqrt(gain[1][tone][line][line].re * gain[1][tone][line][line].re +
                             gain[1][tone][line][line].im * gain[1][tone][line][line].im);
        sum.re += noise_level * amplitude * direct *
                  gaussian(9, (uint64_t)line, (uint64_t)seq, (uint64_t)tone);
        sum.im += noise_level * amplitude * direct *
                  gaussian(10, (uint64_t)line, (uint64_t)seq, (uint64_t)tone);
      }
      normalized = cdiv(sum, gain[1][tone][line][line]);
      received[line][tone] = normalized;
      unit_point(1, line, seq, count, tone, &x_re, &x_im);
      error_re[line][tone] = round_sat(normalized.re - x_re * amplitude, 16);
      error_im[line][tone] = round_sat(normalized.im - x_im * amplitude, 16);
    }
  }
  return lines;
}

void gmb_vec_ch_ds_point(int line, int tone, double *re, double *im) {
  *re = received[line & 3][tone & 0xFFF].re;
  *im = received[line & 3][tone & 0xFFF].im;
}

void gmb_vec_ch_ds_report(int line, int tone, int count, int *data, int *tuser) {
  line &= 3;
  tone &= 0xFFF;
  *data = (int)(((unsigned)error_re[line][tone] & 0xFFFFu) |
                (((unsigned)error_im[line][tone] & 0xFFFFu) << 16));
  *tuser = tone | ((count & 0xFFFF) << 12);
}

/* Gauss-Jordan inverse of the lines in mask, the others left as identity */
static int invert(complex_t matrix[GMB_VEC_LINES][GMB_VEC_LINES], int mask,
                  complex_t inverse[GMB_VEC_LINES][GMB_VEC_LINES]) {
  complex_t work[GMB_VEC_LINES][GMB_VEC_LINES];
  int index[GMB_VEC_LINES];
  int size = 0;
  int i;
  int j;
  int k;

  for (i = 0; i < GMB_VEC_LINES; i++)
    if ((mask >> i) & 1) index[size++] = i;
  for (i = 0; i < GMB_VEC_LINES; i++)
    for (j = 0; j < GMB_VEC_LINES; j++) {
      inverse[i][j].re = i == j ? 1.0 : 0.0;
      inverse[i][j].im = 0.0;
    }
  for (i = 0; i < size; i++)
    for (j = 0; j < size; j++) {
      work[i][j] = matrix[index[i]][index[j]];
      inverse[index[i]][index[j]].re = i == j ? 1.0 : 0.0;
    }
  {
    complex_t result[GMB_VEC_LINES][GMB_VEC_LINES];
    for (i = 0; i < size; i++)
      for (j = 0; j < size; j++) {
        result[i][j].re = i == j ? 1.0 : 0.0;
        result[i][j].im = 0.0;
      }
    for (k = 0; k < size; k++) {
      int pivot = k;
      double best = 0.0;
      complex_t scale;
      for (i = k; i < size; i++) {
        double magnitude = work[i][k].re * work[i][k].re + work[i][k].im * work[i][k].im;
        if (magnitude > best) {
          best = magnitude;
          pivot = i;
        }
      }
      if (best == 0.0) return 0;
      for (j = 0; j < size; j++) {
        complex_t swap = work[k][j];
        work[k][j] = work[pivot][j];
        work[pivot][j] = swap;
        swap = result[k][j];
        result[k][j] = result[pivot][j];
        result[pivot][j] = swap;
      }
      {
        complex_t one = {1.0, 0.0};
        scale = cdiv(one, work[k][k]);
      }
      for (j = 0; j < size; j++) {
        work[k][j] = cmul(work[k][j], scale);
        result[k][j] = cmul(result[k][j], scale);
      }
      for (i = 0; i < size; i++) {
        complex_t factor;
        if (i == k) continue;
        factor = work[i][k];
        for (j = 0; j < size; j++) {
          complex_t product = cmul(factor, work[k][j]);
          work[i][j].re -= product.re;
          work[i][j].im -= product.im;
          product = cmul(factor, result[k][j]);
          result[i][j].re -= product.re;
          result[i][j].im -= product.im;
        }
      }
    }
    for (i = 0; i < size; i++)
      for (j = 0; j < size; j++) inverse[index[i]][index[j]] = result[i][j];
  }
  return 1;
}

/* Coefficient matrix, unit diagonal, of one kind at one tone */
static void solution(int dir, int kind, int mask, int tone, complex_t out[GMB_VEC_LINES][GMB_VEC_LINES]) {
  complex_t (*h)[GMB_VEC_LINES] = gain[dir][tone];
  complex_t inverse[GMB_VEC_LINES][GMB_VEC_LINES];
  int i;
  int j;

  for (i = 0; i < GMB_VEC_LINES; i++)
    for (j = 0; j < GMB_VEC_LINES; j++) {
      out[i][j].re = i == j ? 1.0 : 0.0;
      out[i][j].im = 0.0;
    }
  if (kind == 4) invert(h, mask, inverse);
  for (i = 0; i < GMB_VEC_LINES; i++) {
    for (j = 0; j < GMB_VEC_LINES; j++) {
      complex_t value = {0.0, 0.0};
      if (i == j || !((mask >> i) & 1) || !((mask >> j) & 1)) continue;
      if (kind == 0) {
        int word = gmb_vec_m_coef(dir, tone, i, j);
        value.re = (int16_t)(word & 0xFFFF) / VEC_Q14;
        value.im = (int16_t)((word >> 16) & 0xFFFF) / VEC_Q14;
      } else if (kind == 2) {
        gmb_vec_d_coef(dir, tone, i, j, &value.re, &value.im);
      } else if (kind == 3) {
        complex_t minus = {-h[i][j].re, -h[i][j].im};
        value = cdiv(minus, dir == GMB_VEC_DIR_US ? h[j][j] : h[i][i]);
      } else if (kind == 4) {
        value = cdiv(inverse[i][j], dir == GMB_VEC_DIR_US ? inverse[i][i] : inverse[j][j]);
      }
      out[i][j] = value;
    }
  }
}

void gmb_vec_ch_solution(int dir, int kind, int mask, int tone, int row_line, int column_line,
                         double *re, double *im) {
  complex_t matrix[GMB_VEC_LINES][GMB_VEC_LINES];
  solution(dir & 1, kind, mask, tone & 0xFFF, matrix);
  *re = matrix[row_line & 3][column_line & 3].re;
  *im = matrix[row_line & 3][column_line & 3].im;
}

/* Crosstalk left on line from the other lines of mask, over the tones */
double gmb_vec_ch_residual(int dir, int line, int lo, int hi, int mask, int kind) {
  double crosstalk = 0.0;
  double signal = 0.0;
  int tone;
  dir &= 1;
  line &= 3;
  for (tone = lo; tone <= hi && tone < GMB_VEC_TONES_MAX; tone++) {
    complex_t matrix[GMB_VEC_LINES][GMB_VEC_LINES];
    complex_t (*h)[GMB_VEC_LINES] = gain[dir][tone];
    int column;
    solution(dir, kind, mask, tone, matrix);
    for (column = 0; column < GMB_VEC_LINES; column++) {
      complex_t sum = {0.0, 0.0};
      double power;
      int middle;
      if (!((mask >> column) & 1) && column != line) continue;
      for (middle = 0; middle < GMB_VEC_LINES; middle++) {
        complex_t product = dir == GMB_VEC_DIR_US ? cmul(matrix[line][middle], h[middle][column])
                                                  : cmul(h[line][middle], matrix[middle][column]);
        sum.re += product.re;
        sum.im += product.im;
      }
      power = sum.re * sum.re + sum.im * sum.im;
      if (column == line)
        signal += power;
      else
        crosstalk += power;
    }
  }
  if (signal == 0.0) return 0.0;
  if (crosstalk == 0.0) return -400.0;
  return 10.0 * log10(crosstalk / signal);
}

/* Closed loop in double: the binder's sync sets drive the double path */
void gmb_vec_ch_converge(int dir, int syncs, int step) {
  static const int dsteps[GMB_VEC_LINES] = {2, 2, 2, 2};
  int steps[GMB_VEC_LINES];
  int count;
  int tone;
  int line;
  int column;

  dir &= 1;
  for (line = 0; line < GMB_VEC_LINES; line++) steps[line] = step;
  vec_d_reset_all();

  for (count = 0; count < (dir == GMB_VEC_DIR_US ? 2 * syncs : syncs); count++) {
    int adapt = dir == GMB_VEC_DIR_DS || count >= syncs ? 0xF : 0;
    for (tone = 0; tone < tones_of(); tone++) {
      int x_re[GMB_VEC_LINES];
      int x_im[GMB_VEC_LINES];
      complex_t coef[GMB_VEC_LINES][GMB_VEC_LINES];
      complex_t sent[GMB_VEC_LINES];
      double e_re[GMB_VEC_LINES];
      double e_im[GMB_VEC_LINES];
      complex_t (*h)[GMB_VEC_LINES] = gain[dir][tone];

      for (line = 0; line < GMB_VEC_LINES; line++) {
        unit_point(dir, line, 0, count, tone, &x_re[line], &x_im[line]);
        for (column = 0; column < GMB_VEC_LINES; column++)
          gmb_vec_d_coef(dir, tone, line, column, &coef[line][column].re, &coef[line][column].im);
      }

      if (dir == GMB_VEC_DIR_US) {
        complex_t received_tone[GMB_VEC_LINES];
        for (line = 0; line < GMB_VEC_LINES; line++) {
          received_tone[line].re = received_tone[line].im = 0.0;
          for (column = 0; column < GMB_VEC_LINES; column++) {
            complex_t point = {ldexp(x_re[column], scale_log2[0]), ldexp(x_im[column], scale_log2[0])};
            complex_t product = cmul(h[line][column], point);
            received_tone[line].re += product.re;
            received_tone[line].im += product.im;
          }
        }
        for (line = 0; line < GMB_VEC_LINES; line++) {
          complex_t z = {0.0, 0.0};
          double d_re;
          double d_im;
          for (column = 0; column < GMB_VEC_LINES; column++) {
            complex_t product = cmul(coef[line][column], received_tone[column]);
            z.re += product.re;
            z.im += product.im;
          }
          gmb_vec_d_diag(line, tone, &d_re, &d_im);
          e_re[line] = z.re - (d_re * x_re[line] - d_im * x_im[line]);
          e_im[line] = z.im - (d_re * x_im[line] + d_im * x_re[line]);
        }
        vec_d_us_tone(tone, tone, 0xF, adapt, steps, dsteps, e_re, e_im, x_re, x_im);
      } else {
        double amplitude = ldexp(1.0, scale_log2[1]);
        for (line = 0; line < GMB_VEC_LINES; line++) {
          sent[line].re = sent[line].im = 0.0;
          for (column = 0; column < GMB_VEC_LINES; column++) {
            complex_t point = {x_re[column] * amplitude, x_im[column] * amplitude};
            complex_t product = cmul(coef[line][column], point);
            sent[line].re += product.re;
            sent[line].im += product.im;
          }
        }
        for (line = 0; line < GMB_VEC_LINES; line++) {
          complex_t sum = {0.0, 0.0};
          complex_t normalized;
          for (column = 0; column < GMB_VEC_LINES; column++) {
            complex_t product = cmul(h[line][column], sent[column]);
            sum.re += product.re;
            sum.im += product.im;
          }
          normalized = cdiv(sum, h[line][line]);
          e_re[line] = normalized.re - x_re[line] * amplitude;
          e_im[line] = normalized.im - x_im[line] * amplitude;
        }
        for (line = 0; line < GMB_VEC_LINES; line++)
          vec_d_ds_tone(tone, tone, line, 0xF, step, scale_log2[1], e_re[line], e_im[line], x_re,
                        x_im);
      }
    }
  }
}
