/* DMT transmitter, synthesized loop and AWGN per line */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_model_int.h"

#define LOOP_TAPS_MAX 512
#define HISTORY 64
#define FULL_SCALE 32767.0
#define CREST 5.0
#define POINTS_MAX (1 << 15)

/* In constant-power mode the coefficients land on the unit-energy point with
   two more fraction bits, because GAIN[b] only reaches 2.0 and sqrt(42) for
   6 bits does not fit. The gain then carries sqrt(E_b) / 4. */
#define POWER_HEADROOM 4.0
#define GAIN_MAX 131071.0

typedef struct {
  int configured;
  int log2n;
  int ce;
  int loop_id;
  double snr_db;
  uint64_t random;

  uint8_t bits[GMB_TONES_MAX];
  uint8_t staged_bits[GMB_TONES_MAX];
  int swap_symbol;
  int constant_power;
  double loop[LOOP_TAPS_MAX];
  int loop_taps;
  double scale;
  double sigma;

  double *symbol;
  int symbol_length;
  int symbol_pos;
  int seq;
  double past[LOOP_TAPS_MAX];
  int past_head;
  int clips;

  int16_t *points;
  uint8_t *point_bits;
} channel_t;

static channel_t channel[GMB_M_LINES_MAX];

/* splitmix64, deterministic per seed */
static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(uint64_t *state) {
  return ((double)(next_random(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(uint64_t *state) {
  double u = uniform(state);
  double v = uniform(state);
  return sqrt(-2.0 * log(u)) * cos(2.0 * GMB_PI * v);
}

/* Constellation lists, built once per loading */
static const int *constellation(int bits, int *count, int which) {
  static int xs[16][POINTS_MAX];
  static int ys[16][POINTS_MAX];
  static int counts[16];
  static int ready[16];

  if (!ready[bits]) {
    counts[bits] = gmb_constellation(bits, xs[bits], ys[bits]);
    ready[bits] = 1;
  }
  *count = counts[bits];
  return which ? ys[bits] : xs[bits];
}

static double mean_energy(int bits) {
  static double energy[16];
  static int ready[16];
  int count;
  const int *xs;
  const int *ys;
  double sum = 0.0;
  int index;

  if (ready[bits]) return energy[bits];
  xs = constellation(bits, &count, 0);
  ys = constellation(bits, &count, 1);
  for (index = 0; index < count; index++) sum += (double)xs[index] * xs[index] + (double)ys[index] * ys[index];
  energy[bits] = count ? sum / count : 0.0;
  ready[bits] = 1;
  return energy[bits];
}

/* Loop families */
static void make_loop(channel_t *line) {
  uint64_t state = 0x5EEDull + (uint64_t)line->loop_id * 7919u;
  double energy = 0.0;
  int tap;

  memset(line->loop, 0, sizeof line->loop);
  if (line->loop_id <= 0) {
    line->loop[0] = 1.0;
    line->loop_taps = 1;
    return;
  }

  switch (line->loop_id % 4) {
    case 1: {
      /* short decaying response */
      double decay = 0.6 + 0.2 * uniform(&state);
      line->loop_taps = 16;
      for (tap = 0; tap < 16; tap++)
        line->loop[tap] = pow(decay, tap) * (1.0 + 0.3 * (uniform(&state) - 0.5));
      break;
    }
    case 2: {
      /* low-pass loop with a long tail and a small precursor */
      double tau = 8.0 + 32.0 * uniform(&state);
      line->loop_taps = 256;
      line->loop[0] = 0.15;
      for (tap = 1; tap < 256; tap++) line->loop[tap] = exp(-(tap - 1) / tau);
      break;
    }
    case 3: {
      /* main path and a bridged-tap echo */
      int echo = 50 + (int)(150 * uniform(&state));
      double gain = -0.2 - 0.2 * uniform(&state);
      line->loop_taps = echo + 24;
      for (tap = 0; tap < 24; tap++) {
        double shape = exp(-tap / 4.0);
        line->loop[tap] += shape;
        line->loop[echo + tap] += gain * shape;
      }
      break;
    }
    default: {
      /* mild tilt with ripple */
      line->loop_taps = 8;
      line->loop[0] = 1.0;
      line->loop[1] = -0.5;
      for (tap = 2; tap < 8; tap++) line->loop[tap] = 0.1 * (uniform(&state) - 0.5);
      break;
    }
  }
  for (tap = 0; tap < line->loop_taps; tap++) energy += line->loop[tap] * line->loop[tap];
  for (tap = 0; tap < line->loop_taps; tap++) line->loop[tap] /= sqrt(energy);
}

/* Loop response at tone k */
static void loop_response(const channel_t *line, int tone, double *re, double *im) {
  int n = 1 << line->log2n;
  int tap;
  *re = 0.0;
  *im = 0.0;
  for (tap = 0; tap < line->loop_taps; tap++) {
    double angle = -2.0 * GMB_PI * (double)(((long)tone * tap) % n) / n;
    *re += line->loop[tap] * cos(angle);
    *im += line->loop[tap] * sin(angle);
  }
}

/* Fixed scale from the default loading, so the coefficients stay valid
   whatever loading the tests set later */
static void set_scale(channel_t *state) {
  int n = 1 << state->log2n;
  double power = 0.0;
  int tone;

  for (tone = 1; tone <= n / 2 - 2; tone++) {
    double re;
    double im;
    double energy = state->constant_power ? 1.0 : mean_energy(4);
    loop_response(state, tone, &re, &im);
    power += 2.0 * energy * (re * re + im * im) / n;
  }
  state->scale = power > 0.0 ? FULL_SCALE / CREST / sqrt(power) : 1.0;
}

void gmb_ch_config(int line, int log2n, int ce, int loop_id, double snr_db, int seed) {
  channel_t *state;
  int tone;
  int n;

  if (line < 0 || line >= GMB_M_LINES_MAX || log2n < GMB_M_LOG2N_MIN ||
      log2n > GMB_M_LOG2N_MAX || ce < 0 || ce > (int)GMB_FRAME_CE_MAX) {
    printf("gmb_model: ERROR channel config line %d log2 N %d CE %d\n", line, log2n, ce);
    gmb_m.errors++;
    return;
  }
  state = &channel[line];
  free(state->symbol);
  free(state->points);
  free(state->point_bits);
  memset(state, 0, sizeof *state);

  n = 1 << log2n;
  state->configured = 1;
  state->log2n = log2n;
  state->ce = ce;
  state->loop_id = loop_id;
  state->snr_db = snr_db;
  state->random = (uint64_t)(uint32_t)seed * 0x100000001ull + (uint64_t)line;
  for (tone = 1; tone <= n / 2 - 2; tone++) state->bits[tone] = 4;
  memcpy(state->staged_bits, state->bits, sizeof state->bits);
  state->swap_symbol = -1;
  make_loop(state);
  set_scale(state);
  state->sigma = snr_db >= 200.0 ? 0.0 : FULL_SCALE / CREST * pow(10.0, -snr_db / 20.0);

  state->symbol = GMB_ALLOC(double, n + ce);
  state->points = GMB_ALLOC(int16_t, (size_t)HISTORY * (size_t)n);
  state->point_bits = GMB_ALLOC(uint8_t, (size_t)HISTORY * (size_t)(n / 2));
  if (!state->symbol || !state->points || !state->point_bits) abort();
  state->symbol_length = n + ce;
  state->symbol_pos = state->symbol_length;
  state->seq = -1;
}

void gmb_ch_set_bits(int line, int tone, int bits) {
  if (line < 0 || line >= GMB_M_LINES_MAX || !channel[line].configured || tone < 0 ||
      tone >= (1 << (channel[line].log2n - 1)) || bits < 0 || bits > 15) {
    printf("gmb_model: ERROR channel bits line %d tone %d bits %d\n", line, tone, bits);
    gmb_m.errors++;
    return;
  }
  channel[line].bits[tone] = (uint8_t)bits;
  channel[line].staged_bits[tone] = (uint8_t)bits;
}

static int line_ready(int line, const char *what) {
  if (line >= 0 && line < GMB_M_LINES_MAX && channel[line].configured) return 1;
  printf("gmb_model: ERROR channel %s on line %d, which is not configured\n", what, line);
  gmb_m.errors++;
  return 0;
}

void gmb_ch_stage_bits(int line, int tone, int bits) {
  if (!line_ready(line, "staged bits")) return;
  if (tone < 0 || tone >= (1 << (channel[line].log2n - 1)) || bits < 0 || bits > 15) {
    printf("gmb_model: ERROR staged bits line %d tone %d bits %d\n", line, tone, bits);
    gmb_m.errors++;
    return;
  }
  channel[line].staged_bits[tone] = (uint8_t)bits;
}

void gmb_ch_swap_at(int line, int symbol) {
  if (!line_ready(line, "swap")) return;
  if (symbol <= channel[line].seq) {
    printf("gmb_model: ERROR channel swap at symbol %d, symbol %d already sent\n", symbol,
           channel[line].seq);
    gmb_m.errors++;
    return;
  }
  channel[line].swap_symbol = symbol;
}

void gmb_ch_constant_power(int line, int enable) {
  if (!line_ready(line, "constant power")) return;
  if (channel[line].seq >= 0) {
    printf("gmb_model: ERROR constant power set on line %d after its first symbol\n", line);
    gmb_m.errors++;
    return;
  }
  channel[line].constant_power = enable != 0;
  set_scale(&channel[line]);
}

int gmb_ch_power_gain(int bits) {
  double gain;
  if (bits <= 0 || bits > 15) return -1;
  gain = round(sqrt(mean_energy(bits)) * 65536.0 / POWER_HEADROOM);
  return gain <= GAIN_MAX ? (int)gain : -1;
}

/* Next DMT symbol with its cyclic extension */
static void next_symbol(channel_t *state) {
  int n = 1 << state->log2n;
  int slot;
  int tone;
  int index;
  double *spectrum_re = GMB_ALLOC(double, n);
  double *spectrum_im = GMB_ALLOC(double, n);
  double *time_re = GMB_ALLOC(double, n);
  double *time_im = GMB_ALLOC(double, n);

  if (!spectrum_re || !spectrum_im || !time_re || !time_im) abort();
  state->seq++;
  slot = state->seq % HISTORY;
  if (state->seq == state->swap_symbol) {
    memcpy(state->bits, state->staged_bits, sizeof state->bits);
    state->swap_symbol = -1;
  }

  for (tone = 0; tone < n / 2; tone++) {
    int bits = state->bits[tone];
    int x = 0;
    int y = 0;
    if (bits > 0 && tone > 0) {
      int count;
      const int *xs = constellation(bits, &count, 0);
      const int *ys = constellation(bits, &count, 1);
      int pick = (int)(next_random(&state->random) % (uint64_t)count);
      double unit = state->constant_power ? 1.0 / sqrt(mean_energy(bits)) : 1.0;
      x = xs[pick];
      y = ys[pick];
      spectrum_re[tone] = x * unit;
      spectrum_im[tone] = y * unit;
      spectrum_re[n - tone] = x * unit;
      spectrum_im[n - tone] = -y * unit;
    } else {
      bits = 0;
    }
    state->points[(size_t)slot * n + 2 * tone] = (int16_t)x;
    state->points[(size_t)slot * n + 2 * tone + 1] = (int16_t)y;
    state->point_bits[(size_t)slot * (n / 2) + tone] = (uint8_t)bits;
  }

  gmb_fft_double(state->log2n, spectrum_re, spectrum_im, time_re, time_im, 1);
  /* A cyclic extension longer than the symbol wraps around it more than once */
  for (index = 0; index < state->ce; index++)
    state->symbol[index] = time_re[((index - state->ce) % n + n) % n];
  memcpy(state->symbol + state->ce, time_re, sizeof(double) * (size_t)n);
  state->symbol_pos = 0;

  free(spectrum_re);
  free(spectrum_im);
  free(time_re);
  free(time_im);
}

int gmb_ch_next_sample(int line) {
  channel_t *state;
  double sum = 0.0;
  double value;
  int tap;

  if (line < 0 || line >= GMB_M_LINES_MAX || !channel[line].configured) {
    printf("gmb_model: ERROR channel of line %d is not configured\n", line);
    gmb_m.errors++;
    return 0;
  }
  state = &channel[line];
  if (state->symbol_pos >= state->symbol_length) next_symbol(state);

  state->past_head = (state->past_head + LOOP_TAPS_MAX - 1) % LOOP_TAPS_MAX;
  state->past[state->past_head] = state->symbol[state->symbol_pos++];
  for (tap = 0; tap < state->loop_taps; tap++)
    sum += state->loop[tap] * state->past[(state->past_head + tap) % LOOP_TAPS_MAX];

  value = round(sum * state->scale + state->sigma * gaussian(&state->random));
  if (value > 32767.0 || value < -32768.0) {
    state->clips++;
    value = value > 0.0 ? 32767.0 : -32768.0;
  }
  return (int)value;
}

int gmb_ch_clip_count(int line) {
  return (line >= 0 && line < GMB_M_LINES_MAX) ? channel[line].clips : 0;
}

int gmb_ch_tx_point(int line, int seq, int tone, int *re, int *im) {
  channel_t *state;
  int n;
  int slot;

  *re = 0;
  *im = 0;
  if (line < 0 || line >= GMB_M_LINES_MAX || !channel[line].configured) return -1;
  state = &channel[line];
  n = 1 << state->log2n;
  if (seq < 0 || seq > state->seq || seq <= state->seq - HISTORY || tone < 0 || tone >= n / 2)
    return -1;
  slot = seq % HISTORY;
  *re = state->points[(size_t)slot * n + 2 * tone];
  *im = state->points[(size_t)slot * n + 2 * tone + 1];
  return state->point_bits[(size_t)slot * (n / 2) + tone];
}

/* Ideal FEQ coefficient for unity gain and slope 0 */
void gmb_ch_feq_coef(int line, int tone, const int *teq_taps, int teq_shift, int *cr, int *ci,
                     int *e) {
  channel_t *state;
  double hr;
  double hi;
  double tr = 0.0;
  double ti = 0.0;
  double gr;
  double gi;
  double magnitude;
  double wanted_re;
  double wanted_im;
  int n;
  int tap;
  int shift;

  *cr = 0;
  *ci = 0;
  *e = 0;
  if (line < 0 || line >= GMB_M_LINES_MAX || !channel[line].configured) return;
  state = &channel[line];
  n = 1 << state->log2n;

  loop_response(state, tone, &hr, &hi);
  for (tap = 0; tap < GMB_M_TEQ_TAPS; tap++) {
    double angle = -2.0 * GMB_PI * (double)(((long)tone * tap) % n) / n;
    tr += teq_taps[tap] * cos(angle);
    ti += teq_taps[tap] * sin(angle);
  }
  gr = (hr * tr - hi * ti) * state->scale * ldexp(1.0, -teq_shift);
  gi = (hr * ti + hi * tr) * state->scale * ldexp(1.0, -teq_shift);
  magnitude = gr * gr + gi * gi;
  if (magnitude == 0.0) return;

  /* 1024 / G puts the tone on the odd-integer grid with 10 fraction bits */
  wanted_re = 1024.0 * gr / magnitude;
  wanted_im = -1024.0 * gi / magnitude;
  if (state->constant_power) {
    wanted_re *= POWER_HEADROOM;
    wanted_im *= POWER_HEADROOM;
  }
  for (shift = 63; shift >= 0; shift--) {
    double mr = round(ldexp(wanted_re, shift));
    double mi = round(ldexp(wanted_im, shift));
    if (fabs(mr) <= 131071.0 && fabs(mi) <= 131071.0) {
      *cr = (int)mr;
      *ci = (int)mi;
      *e = shift;
      return;
    }
  }
  /* a gain too large for a right shift of 0 is clamped */
  *cr = (int)fmax(-131071.0, fmin(131071.0, round(wanted_re)));
  *ci = (int)fmax(-131071.0, fmin(131071.0, round(wanted_im)));
}
