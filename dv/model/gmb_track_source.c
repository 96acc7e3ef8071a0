/* DMT transmitter with pilots, sampled by the line's VCXO-pulled clock */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_model_int.h"
/* The tracker model names two sizes that the register header also defines */
#undef GMB_TRK_PILOTS
#undef GMB_TRK_WORDS
#include "gmb_trk_model.h"

#define HISTORY 128
#define TIME_RING (1 << 16)

typedef struct {
  int configured;
  int log2n;
  int ce;
  int bits;
  int pilot[2];
  int pilot_point[2];
  double amplitude;
  double sigma;
  uint64_t random;

  /* far-end time of the next sample, in transmitter samples */
  int64_t time_whole;
  double time_fraction;
  int64_t count;
  double *times;

  /* symbols generated so far, period j in slot (j + 1) % HISTORY */
  int64_t newest;
  int16_t *points;
  uint8_t *point_bits;
} track_source_t;

static track_source_t source[GMB_M_LINES_MAX];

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

static int slot_of(int64_t period) { return (int)((period + 1) % HISTORY); }

static int is_pilot(const track_source_t *state, int tone) {
  return tone == state->pilot[0] || tone == state->pilot[1];
}

/* Draw the points of every period up to the given one */
static void make_symbols(track_source_t *state, int64_t period) {
  int half = 1 << (state->log2n - 1);
  int xs[256];
  int ys[256];
  int count = gmb_constellation(state->bits, xs, ys);

  while (state->newest < period) {
    int slot;
    state->newest++;
    slot = slot_of(state->newest);
    for (int tone = 0; tone < half; tone++) {
      int x = 0;
      int y = 0;
      int bits = 0;
      if (is_pilot(state, tone)) {
        x = state->pilot_point[tone == state->pilot[0] ? 0 : 1];
        y = x;
        bits = 2;
      } else if (tone >= 1 && tone <= half - 2 && count > 0) {
        int pick = (int)(next_random(&state->random) % (uint64_t)count);
        x = xs[pick];
        y = ys[pick];
        bits = state->bits;
      }
      state->points[(size_t)slot * (size_t)(2 * half) + 2 * (size_t)tone] = (int16_t)x;
      state->points[(size_t)slot * (size_t)(2 * half) + 2 * (size_t)tone + 1] = (int16_t)y;
      state->point_bits[(size_t)slot * (size_t)half + (size_t)tone] = (uint8_t)bits;
    }
  }
}

void gmb_trs_config(int line, int log2n, int ce, int bits, int pilot0, int pilot1,
                    double snr_db, int seed) {
  track_source_t *state;
  int half;
  double energy = 0.0;
  int xs[256];
  int ys[256];
  int count;

  if (line < 0 || line >= GMB_M_LINES_MAX || log2n < GMB_M_LOG2N_MIN ||
      log2n > GMB_M_LOG2N_MAX || ce < 0 || ce > (int)GMB_FRAME_CE_MAX || bits < 1 || bits > 6) {
    printf("gmb_model: ERROR tracking source line %d log2 N %d CE %d bits %d\n", line, log2n, ce,
           bits);
    gmb_m.errors++;
    return;
  }
  state = &source[line];
  free(state->times);
  free(state->points);
  free(state->point_bits);
  memset(state, 0, sizeof *state);

  half = 1 << (log2n - 1);
  state->configured = 1;
  state->log2n = log2n;
  state->ce = ce;
  state->bits = bits;
  state->pilot[0] = pilot0;
  state->pilot[1] = pilot1;
  state->pilot_point[0] = 1;
  state->pilot_point[1] = 1;
  state->random = (uint64_t)(uint32_t)seed * 0x100000001ull + 0x7AC0ull + (uint64_t)line;

  /* Full scale over a crest factor of 5 for the data tones */
  count = gmb_constellation(bits, xs, ys);
  for (int index = 0; index < count; index++)
    energy += (double)xs[index] * xs[index] + (double)ys[index] * ys[index];
  energy /= count;
  state->amplitude = 32767.0 / 5.0 / sqrt(energy * (half - 2) / 2.0);

  /* Bin SNR of a pilot: the pilot's cosine has amplitude a x sqrt(2) */
  state->sigma = state->amplitude * sqrt(2.0) * sqrt((double)(1 << log2n)) / 2.0 *
                 pow(10.0, -snr_db / 20.0);

  /* Start half the prefix early, so the window can drift either way without crossing a symbol */
  state->time_whole = -(ce / 2);
  state->time_fraction = 0.0;
  state->newest = -2;
  state->times = GMB_ALLOC(double, TIME_RING);
  state->points = GMB_ALLOC(int16_t, (size_t)HISTORY * (size_t)(2 * half));
  state->point_bits = GMB_ALLOC(uint8_t, (size_t)HISTORY * (size_t)half);
  if (!state->times || !state->points || !state->point_bits) abort();

  /* The lock meter takes the frame from the tracker model's own pilot line */
  gmb_trk_line_config(line, log2n, ce, 0.0, 200.0, seed);
  gmb_trk_meter_reset(line);
}

int gmb_trs_next_sample(int line) {
  track_source_t *state;
  int size;
  int64_t period_length;
  int64_t period;
  int64_t position;
  double tau;
  double value = 0.0;
  double step_re;
  double step_im;
  double rotor_re = 1.0;
  double rotor_im = 0.0;
  int slot;
  double rate;

  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) {
    printf("gmb_model: ERROR tracking source of line %d is not configured\n", line);
    gmb_m.errors++;
    return 0;
  }
  state = &source[line];
  size = 1 << state->log2n;
  period_length = size + state->ce;

  /* Period and position in it, the body starting after the prefix */
  period = state->time_whole >= 0 ? state->time_whole / period_length
                                  : -((-state->time_whole + period_length - 1) / period_length);
  position = state->time_whole - period * period_length;
  tau = (double)(position - state->ce) + state->time_fraction;
  make_symbols(state, period);
  slot = slot_of(period);

  step_re = cos(2.0 * GMB_PI * tau / size);
  step_im = sin(2.0 * GMB_PI * tau / size);
  for (int tone = 1; tone < size / 2; tone++) {
    double next_re = rotor_re * step_re - rotor_im * step_im;
    double next_im = rotor_re * step_im + rotor_im * step_re;
    int x = state->points[(size_t)slot * (size_t)size + 2 * (size_t)tone];
    int y = state->points[(size_t)slot * (size_t)size + 2 * (size_t)tone + 1];
    rotor_re = next_re;
    rotor_im = next_im;
    value += x * rotor_re - y * rotor_im;
  }
  value = value * state->amplitude + state->sigma * gaussian(&state->random);

  state->times[state->count % TIME_RING] = (double)state->time_whole + state->time_fraction;
  state->count++;
  rate = 1.0 + 1e-6 * gmb_vcxo_ppm(line);
  state->time_fraction += 1.0 / rate;
  while (state->time_fraction >= 1.0) {
    state->time_fraction -= 1.0;
    state->time_whole++;
  }

  value = nearbyint(value);
  if (value > 32767.0) value = 32767.0;
  if (value < -32768.0) value = -32768.0;
  return (int)value;
}

/* Data tones divided down, with the pilots kept where they were, to leave room for a large pilot */
void gmb_trs_headroom(int line, int divisor) {
  track_source_t *state;

  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured || divisor < 1) {
    printf("gmb_model: ERROR headroom %d on line %d\n", divisor, line);
    gmb_m.errors++;
    return;
  }
  state = &source[line];
  state->amplitude /= divisor;
  for (int pilot = 0; pilot < 2; pilot++) state->pilot_point[pilot] *= divisor;
}

/* A pilot whose cosine alone peaks at the given fraction of full scale. Its point is a whole
   multiple of the data tones' unit, so it can only be raised. */
void gmb_trs_pilot_scale(int line, int pilot, double full_scale) {
  track_source_t *state;
  int point;

  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured || pilot < 0 || pilot > 1) {
    printf("gmb_model: ERROR pilot %d of line %d has no tracking source\n", pilot, line);
    gmb_m.errors++;
    return;
  }
  state = &source[line];
  point = (int)floor(full_scale * 32767.0 / (state->amplitude * sqrt(2.0)));
  state->pilot_point[pilot] = point < 1 ? 1 : point;
}

int gmb_trs_active(int line) {
  return line >= 0 && line < GMB_M_LINES_MAX && source[line].configured;
}

/* Far-end time of the line's sample with this index, counted from 0 at configuration */
double gmb_trs_time(int line, long long index) {
  const track_source_t *state = &source[line & 3];
  if (!state->configured || index < 0 || index >= state->count || index + TIME_RING <= state->count)
    return NAN;
  return state->times[index % TIME_RING];
}

/* Transmitted point of framer symbol seq, which is transmitter period seq */
int gmb_trs_tx_point(int line, int seq, int tone, int *re, int *im) {
  const track_source_t *state;
  int half;
  int slot;

  *re = 0;
  *im = 0;
  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) return -1;
  state = &source[line];
  half = 1 << (state->log2n - 1);
  if (seq < 0 || seq > state->newest || seq + HISTORY - 2 <= state->newest || tone < 0 ||
      tone >= half)
    return -1;
  slot = slot_of(seq);
  *re = state->points[(size_t)slot * (size_t)(2 * half) + 2 * (size_t)tone];
  *im = state->points[(size_t)slot * (size_t)(2 * half) + 2 * (size_t)tone + 1];
  return state->point_bits[(size_t)slot * (size_t)half + (size_t)tone];
}

/* FEQ coefficient for a window that starts delay samples after the body, through the TEQ */
void gmb_trs_feq_coef(int line, int tone, const int *teq_taps, int teq_shift, double delay,
                      int *cr, int *ci, int *e) {
  const track_source_t *state;
  int size;
  double tr = 0.0;
  double ti = 0.0;
  double gr;
  double gi;
  double magnitude;
  double wanted_re;
  double wanted_im;
  double angle;

  *cr = 0;
  *ci = 0;
  *e = 0;
  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) return;
  state = &source[line];
  size = 1 << state->log2n;

  for (int tap = 0; tap < GMB_M_TEQ_TAPS; tap++) {
    double tap_angle = -2.0 * GMB_PI * (double)(((long)tone * tap) % size) / size;
    tr += teq_taps[tap] * cos(tap_angle);
    ti += teq_taps[tap] * sin(tap_angle);
  }

  /* The block's FFT is unitary, so a cosine of amplitude a gives a sqrt(N) / 2 */
  angle = 2.0 * GMB_PI * tone * delay / size;
  tr *= ldexp(1.0, -teq_shift) * state->amplitude * sqrt((double)size) / 2.0;
  ti *= ldexp(1.0, -teq_shift) * state->amplitude * sqrt((double)size) / 2.0;
  gr = tr * cos(angle) - ti * sin(angle);
  gi = tr * sin(angle) + ti * cos(angle);
  magnitude = gr * gr + gi * gi;
  if (magnitude == 0.0) return;

  wanted_re = 1024.0 * gr / magnitude;
  wanted_im = -1024.0 * gi / magnitude;
  for (int shift = 63; shift >= 0; shift--) {
    double mr = round(ldexp(wanted_re, shift));
    double mi = round(ldexp(wanted_im, shift));
    if (fabs(mr) <= 131071.0 && fabs(mi) <= 131071.0) {
      *cr = (int)mr;
      *ci = (int)mi;
      *e = shift;
      return;
    }
  }
}
