/* Correlator: job sequence, lane arithmetic and correlation memory, and the periodic training source */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"

enum { JOB_IDLE, JOB_SETUP, JOB_RUN };
enum { PASS_RYY, PASS_C, PASS_RXX };

typedef struct {
  /* job parameters, fixed at the start */
  int taps;
  int window;
  int lags;
  int delay0;
  int periods_log2;
  int shift;
  int passes;
  int c_groups;

  /* job state */
  int state;
  int pass;
  int setup_clean;
  int periods_done;
  int first;
  int ref_unknown;
  int64_t acc[GMB_COR_LANES];

  /* feed history, newest at head */
  int history[GMB_COR_HISTORY];
  int history_head;
  int prev_last_kept;

  /* status */
  int saturated;
  int done;
  int ended_recently;

  /* memory */
  int64_t word[GMB_COR_WORDS];
  uint8_t known[GMB_COR_WORDS];
  int64_t prev[GMB_COR_WORDS];
  uint8_t prev_known[GMB_COR_WORDS];
  uint8_t recent[GMB_COR_WORDS];
} cor_line_t;

static cor_line_t cor[GMB_M_LINES_MAX];

/* Passes in job order: ryy, the c groups, the rxx groups */
static int pass_kind(const cor_line_t *job, int pass) {
  if (pass == 0) return PASS_RYY;
  if (pass <= job->c_groups) return PASS_C;
  return PASS_RXX;
}

static int pass_group(const cor_line_t *job, int pass) {
  int kind = pass_kind(job, pass);
  if (kind == PASS_C) return pass - 1;
  if (kind == PASS_RXX) return pass - 1 - job->c_groups;
  return 0;
}

static int pass_periods(const cor_line_t *job, int pass) {
  return pass_kind(job, pass) == PASS_RXX ? 1 : 1 << job->periods_log2;
}

/* Target word of accumulator j of a pass, or -1 when its lag is out of range */
static int pass_word(const cor_line_t *job, int pass, int j) {
  int group = pass_group(job, pass);
  int lag;

  switch (pass_kind(job, pass)) {
    case PASS_RYY:
      return j < job->taps ? GMB_COR_RYY_BASE + j : -1;
    case PASS_C:
      lag = GMB_COR_LANES * group + GMB_COR_LANES - 1 - j;
      return (lag >= 0 && lag < job->lags) ? GMB_COR_C_BASE + lag : -1;
    default:
      lag = GMB_COR_LANES * group + j;
      return lag < job->window ? GMB_COR_RXX_BASE + lag : -1;
  }
}

static void word_write(cor_line_t *job, int index, int64_t value, int known) {
  job->prev[index] = job->word[index];
  job->prev_known[index] = job->known[index];
  job->recent[index] = 1;
  job->word[index] = value;
  job->known[index] = (uint8_t)(known != 0);
}

static int64_t sat48(cor_line_t *job, int64_t value) {
  int64_t clamped = gmb_sat(value, GMB_COR_ACC_WIDTH);
  if (clamped != value) job->saturated = 1;
  return clamped;
}

/* Reference sample i of the line's window, or GMB_UNKNOWN */
static int ref_sample(int line, int index) {
  gmb_line_t *state = &gmb_m.line[line];
  int word = index / 2;
  if (!state->ref_known[word]) return GMB_UNKNOWN;
  return gmb_sext(state->ref[word] >> (16 * (index & 1)), 16);
}

static int history_at(const cor_line_t *job, int back) {
  return job->history[(job->history_head + back - 1) % GMB_COR_HISTORY];
}

static void history_push(cor_line_t *job, int value) {
  job->history_head = (job->history_head + GMB_COR_HISTORY - 1) % GMB_COR_HISTORY;
  job->history[job->history_head] = value;
}

/* Reset and job control */
void gmb_cor_reset(void) {
  int line;
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    cor_line_t *job = &cor[line];
    memset(job, 0, sizeof *job);
  }
}

void gmb_cor_soft_reset(int line) {
  cor_line_t *job = &cor[line];
  int index;

  if (job->state == JOB_IDLE && !job->ended_recently) return;
  job->state = JOB_IDLE;
  job->ended_recently = 0;

  /* a clear or write-back still on its way may or may not land */
  for (index = 0; index < GMB_COR_WORDS; index++)
    if (job->recent[index]) job->known[index] = 0;
}

void gmb_cor_quiescent(void) {
  int line;
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    memset(cor[line].recent, 0, sizeof cor[line].recent);
    cor[line].ended_recently = 0;
  }
}

int gmb_cor_cfg0_valid(uint32_t value) {
  uint32_t taps = GMB_FIELD_GET(value, GMB_COR_CFG0_TAPS);
  uint32_t window = GMB_FIELD_GET(value, GMB_COR_CFG0_WINDOW);
  uint32_t delays = GMB_FIELD_GET(value, GMB_COR_CFG0_DELAYS);
  return taps >= 8 && taps <= 32 && window >= 1 && window <= 128 && delays >= 1 && delays <= 32;
}

void gmb_cor_start(int line, uint32_t cfg0, uint32_t cfg1) {
  cor_line_t *job = &cor[line];
  int index;

  job->taps = (int)GMB_FIELD_GET(cfg0, GMB_COR_CFG0_TAPS);
  job->window = (int)GMB_FIELD_GET(cfg0, GMB_COR_CFG0_WINDOW);
  job->lags = job->taps + job->window + (int)GMB_FIELD_GET(cfg0, GMB_COR_CFG0_DELAYS) - 2;
  job->delay0 = (int)GMB_FIELD_GET(cfg1, GMB_COR_CFG1_DELAY0);
  job->periods_log2 = (int)GMB_FIELD_GET(cfg1, GMB_COR_CFG1_PERIODS_LOG2);
  job->shift = (int)GMB_FIELD_GET(cfg1, GMB_COR_CFG1_SHIFT);
  job->c_groups = (job->lags + GMB_COR_LANES - 1) / GMB_COR_LANES;
  job->passes = 1 + job->c_groups + (job->window + GMB_COR_LANES - 1) / GMB_COR_LANES;

  job->state = JOB_SETUP;
  job->pass = 0;
  job->setup_clean = 0;
  job->periods_done = 0;
  job->first = 0;
  job->ref_unknown = 0;
  job->saturated = 0;
  job->done = 0;
  for (index = 0; index < GMB_COR_WORDS; index++) word_write(job, index, 0, 1);
}

int gmb_cor_busy(int line) {
  if (cor[line].state != JOB_IDLE) return 1;
  return cor[line].ended_recently ? -1 : 0;
}

/* The period start now being taken ends the job's last pass */
int gmb_cor_last_pass_ends(int line) {
  const cor_line_t *job = &cor[line];
  return job->state == JOB_RUN && job->pass == job->passes - 1 &&
         job->periods_done + 1 == pass_periods(job, job->pass);
}

uint32_t gmb_cor_status(int line, uint32_t *known) {
  cor_line_t *job = &cor[line];
  uint32_t value = GMB_FIELD_PUT(job->state != JOB_IDLE, GMB_COR_STATUS_BUSY) |
                   GMB_FIELD_PUT(job->done, GMB_COR_STATUS_DONE) |
                   GMB_FIELD_PUT(job->saturated, GMB_COR_STATUS_SATURATED);

  *known = 0xFFFFFFFFu;
  if (gmb_m.quiescent) return value;

  /* the block finishes a pass after the model, never before */
  if (job->ended_recently) *known &= ~(GMB_COR_STATUS_BUSY_MASK | GMB_COR_STATUS_DONE_MASK);
  if (job->saturated) *known &= ~GMB_COR_STATUS_SATURATED_MASK;
  return value;
}

int gmb_cor_word(int line, int entry, int64_t *values) {
  cor_line_t *job = &cor[line];
  int count = 0;

  if (!job->known[entry]) return 0;
  values[count++] = job->word[entry];
  if (job->recent[entry] && !gmb_m.quiescent) {
    if (!job->prev_known[entry]) return 0;
    if (job->prev[entry] != job->word[entry]) values[count++] = job->prev[entry];
  }
  return count;
}

void gmb_cor_write(int line, int entry, int64_t value) {
  cor_line_t *job = &cor[line];
  job->word[entry] = value;
  job->known[entry] = 1;
  job->recent[entry] = 0;
}

/* End of a pass: its sums are added into memory */
static void end_pass(int line) {
  cor_line_t *job = &cor[line];
  int entry;
  int j;

  /* the start's clear has reached every word before the first pass ends */
  if (job->pass == 0)
    for (entry = 0; entry < GMB_COR_WORDS; entry++) {
      job->prev[entry] = job->word[entry];
      job->prev_known[entry] = job->known[entry];
    }

  for (j = 0; j < GMB_COR_LANES; j++) {
    int index = pass_word(job, job->pass, j);
    if (index < 0) continue;
    word_write(job, index, sat48(job, job->word[index] + job->acc[j]),
               job->known[index] && !job->ref_unknown);
  }
  job->pass++;
  job->ref_unknown = 0;
  if (job->pass < job->passes) {
    job->state = JOB_SETUP;
    return;
  }

  gmb_line_t *state = &gmb_m.line[line];
  job->state = JOB_IDLE;
  job->done = 1;
  job->ended_recently = !gmb_m.quiescent;
  gmb_irq_event(&state->irq[GMB_IRQ_COR_DONE], state->irq[GMB_IRQ_COR_DONE].clears);
}

/* Job state at a period start */
static void period_rules(int line, int clean) {
  cor_line_t *job = &cor[line];

  if (job->state == JOB_SETUP) {
    if (job->setup_clean && clean) {
      job->state = JOB_RUN;
      job->periods_done = 0;
      job->first = 1;
    } else {
      job->setup_clean = clean;
    }
    return;
  }

  if (job->periods_done + 1 == pass_periods(job, job->pass)) {
    end_pass(line);
    job->setup_clean = clean;
  } else if (!clean) {
    job->state = JOB_SETUP;
    job->setup_clean = 0;
  } else {
    job->periods_done++;
  }
}

/* Terms of one sample of a running pass */
static void accumulate(int line, const gmb_cor_sample_t *sample, int feed) {
  cor_line_t *job = &cor[line];
  int kind = pass_kind(job, job->pass);
  int group = pass_group(job, job->pass);
  int n = 1 << sample->log2n;
  int other = sample->value;
  int j;

  if (kind == PASS_C) {
    int offset = job->delay0 - job->taps + GMB_COR_LANES * (group + 1);
    other = ref_sample(line, (int)((uint32_t)(sample->pos - offset) & (uint32_t)(n - 1)));
  } else if (kind == PASS_RXX) {
    other = feed;
  }
  if (other == GMB_UNKNOWN || feed == GMB_UNKNOWN) job->ref_unknown = 1;

  for (j = 0; j < GMB_COR_LANES; j++) {
    int back = kind == PASS_RXX ? GMB_COR_LANES * group + j : j;
    int past = back == 0 ? feed : history_at(job, back);
    int64_t term = 0;

    if (pass_word(job, job->pass, j) >= 0 && other != GMB_UNKNOWN && past != GMB_UNKNOWN)
      term = gmb_rs((int64_t)other * past, job->shift);
    if (job->first)
      job->acc[j] = term;
    else
      job->acc[j] = sat48(job, job->acc[j] + term);
  }
  job->first = 0;
}

void gmb_cor_sample(int line, const gmb_cor_sample_t *sample) {
  cor_line_t *job = &cor[line];
  int feed;

  if (job->state != JOB_IDLE && sample->period_start)
    period_rules(line, job->prev_last_kept && !sample->moved);
  job->prev_last_kept = sample->last_kept;
  if (job->state == JOB_IDLE) return;

  if (pass_kind(job, job->pass) == PASS_RXX)
    feed = ref_sample(line, sample->pos & ((1 << sample->log2n) - 1));
  else
    feed = sample->value;
  if (job->state == JOB_RUN) accumulate(line, sample, feed);
  history_push(job, feed);
}

/* Periodic training source
   Each line sends one fixed DMT symbol with its cyclic extension over and
   over, or fresh random 16-QAM symbols once switched to data. The fixed
   symbol is also what the line's reference window holds. */

#define SOURCE_HISTORY 64
#define SOURCE_LOOP_TAPS 8
#define SOURCE_BITS 4
#define SOURCE_FULL_SCALE 32767.0
#define SOURCE_CREST 5.0

/* A power of two, so a training scale can undo it exactly: with unitary
   transforms a point P arrives as a tone of 1024 H P */
#define SOURCE_SCALE 1024.0

typedef struct {
  int configured;
  int log2n;
  int ce;
  int data;
  int seq;
  double loop[SOURCE_LOOP_TAPS];
  int loop_taps;
  double past[SOURCE_LOOP_TAPS];
  double sigma;
  uint64_t random;

  int16_t *training;
  int8_t *training_points;
  int16_t *symbol;
  int symbol_pos;
  int8_t *points;
} source_t;

static source_t source[GMB_M_LINES_MAX];

static uint64_t source_random(source_t *line) {
  line->random ^= line->random << 13;
  line->random ^= line->random >> 7;
  line->random ^= line->random << 17;
  return line->random;
}

static double source_gaussian(source_t *line) {
  double u = ((double)(source_random(line) >> 11) + 0.5) / 9007199254740992.0;
  double v = ((double)(source_random(line) >> 11) + 0.5) / 9007199254740992.0;
  return sqrt(-2.0 * log(u)) * cos(2.0 * GMB_PI * v);
}

/* Random 16-QAM points on tones 1 .. N/2-2, turned into 16-bit time samples */
static void source_symbol(source_t *line, int16_t *samples, int8_t *points) {
  int n = 1 << line->log2n;
  double *spectrum_re = GMB_ALLOC(double, n);
  double *spectrum_im = GMB_ALLOC(double, n);
  double *time_re = GMB_ALLOC(double, n);
  double *time_im = GMB_ALLOC(double, n);
  int tone;
  int index;

  if (!spectrum_re || !spectrum_im || !time_re || !time_im) abort();
  memset(points, 0, (size_t)n);
  for (tone = 1; tone <= n / 2 - 2; tone++) {
    int x = 2 * (int)(source_random(line) % 4) - 3;
    int y = 2 * (int)(source_random(line) % 4) - 3;
    points[2 * tone] = (int8_t)x;
    points[2 * tone + 1] = (int8_t)y;
    spectrum_re[tone] = x;
    spectrum_im[tone] = y;
    spectrum_re[n - tone] = x;
    spectrum_im[n - tone] = -y;
  }
  gmb_fft_double(line->log2n, spectrum_re, spectrum_im, time_re, time_im, 1);

  for (index = 0; index < n; index++)
    samples[index] = (int16_t)gmb_sat((int64_t)lround(time_re[index] * SOURCE_SCALE), 16);

  free(spectrum_re);
  free(spectrum_im);
  free(time_re);
  free(time_im);
}

static void source_free(source_t *line) {
  free(line->training);
  free(line->training_points);
  free(line->symbol);
  free(line->points);
  memset(line, 0, sizeof *line);
}

static int source_setup(int line, int log2n, int ce, int seed) {
  source_t *state;
  int n = 1 << log2n;

  if (line < 0 || line >= GMB_M_LINES_MAX || log2n < GMB_M_LOG2N_MIN ||
      log2n > GMB_M_LOG2N_MAX || ce < 0 || ce > (int)GMB_FRAME_CE_MAX) {
    printf("gmb_model: ERROR training source line %d log2 N %d CE %d\n", line, log2n, ce);
    gmb_m.errors++;
    return 0;
  }
  state = &source[line];
  source_free(state);
  state->configured = 1;
  state->log2n = log2n;
  state->ce = ce;
  state->seq = -1;
  state->random = 0x243F6A8885A308D3ull ^ ((uint64_t)(uint32_t)seed << 8) ^ (uint64_t)line;
  state->loop[0] = 1.0;
  state->loop_taps = 1;
  state->training = GMB_ALLOC(int16_t, n);
  state->training_points = GMB_ALLOC(int8_t, n);
  state->symbol = GMB_ALLOC(int16_t, n);
  state->points = GMB_ALLOC(int8_t, (size_t)SOURCE_HISTORY * (size_t)n);
  if (!state->training || !state->training_points || !state->symbol || !state->points) abort();
  state->symbol_pos = n + ce;
  return 1;
}

void gmb_trn_config(int line, int log2n, int ce, int loop_id, double snr_db, int seed) {
  static const double loops[3][SOURCE_LOOP_TAPS] = {
      {1.0},
      {0.8, 0.45, -0.25, 0.1},
      {0.6, -0.5, 0.35, 0.2, -0.1, 0.05},
  };
  source_t *state;
  double energy = 0.0;
  int tap;

  if (!source_setup(line, log2n, ce, seed)) return;
  state = &source[line];
  loop_id = loop_id < 0 ? 0 : loop_id % 3;
  state->loop_taps = SOURCE_LOOP_TAPS;
  for (tap = 0; tap < SOURCE_LOOP_TAPS; tap++) {
    state->loop[tap] = loops[loop_id][tap];
    energy += state->loop[tap] * state->loop[tap];
  }
  for (tap = 0; tap < SOURCE_LOOP_TAPS; tap++) state->loop[tap] /= sqrt(energy);
  state->sigma =
      snr_db >= 200.0 ? 0.0 : SOURCE_FULL_SCALE / SOURCE_CREST * pow(10.0, -snr_db / 20.0);
  source_symbol(state, state->training, state->training_points);
}

void gmb_trn_constant(int line, int log2n, int value) {
  source_t *state;
  int index;

  if (!source_setup(line, log2n, 0, 1)) return;
  state = &source[line];
  for (index = 0; index < (1 << log2n); index++)
    state->training[index] = (int16_t)gmb_sat(value, 16);
}

void gmb_trn_data(int line, int on) {
  if (line >= 0 && line < GMB_M_LINES_MAX) source[line].data = on != 0;
}

int gmb_trn_ref_word(int line, int word) {
  source_t *state;
  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) return 0;
  state = &source[line];
  if (word < 0 || word >= (1 << (state->log2n - 1))) return 0;
  return (int)(((uint32_t)(uint16_t)state->training[2 * word + 1] << 16) |
               (uint16_t)state->training[2 * word]);
}

static void source_next_symbol(source_t *state) {
  int n = 1 << state->log2n;
  int slot;

  state->seq++;
  slot = state->seq % SOURCE_HISTORY;
  if (state->data) {
    source_symbol(state, state->symbol, state->points + (size_t)slot * n);
  } else {
    memcpy(state->symbol, state->training, sizeof(int16_t) * (size_t)n);
    memcpy(state->points + (size_t)slot * n, state->training_points, (size_t)n);
  }
  state->symbol_pos = 0;
}

int gmb_trn_next_sample(int line) {
  source_t *state;
  int n;
  int index;
  int tap;
  double sum = 0.0;

  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) {
    printf("gmb_model: ERROR training source of line %d is not configured\n", line);
    gmb_m.errors++;
    return 0;
  }
  state = &source[line];
  n = 1 << state->log2n;
  if (state->symbol_pos >= n + state->ce) source_next_symbol(state);

  /* cyclic extension: the symbol's last CE samples first */
  index = state->symbol_pos - state->ce;
  if (index < 0) index += n;
  state->symbol_pos++;

  memmove(&state->past[1], &state->past[0], sizeof(double) * (SOURCE_LOOP_TAPS - 1));
  state->past[0] = state->symbol[index];
  for (tap = 0; tap < state->loop_taps; tap++) sum += state->loop[tap] * state->past[tap];
  if (state->sigma > 0.0) sum += state->sigma * source_gaussian(state);
  return (int)gmb_sat((int64_t)lround(sum), 16);
}

int gmb_trn_tx_point(int line, int seq, int tone, int *re, int *im) {
  source_t *state;
  int n;
  int slot;

  *re = 0;
  *im = 0;
  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured) return -1;
  state = &source[line];
  n = 1 << state->log2n;
  if (seq < 0 || seq > state->seq || seq <= state->seq - SOURCE_HISTORY || tone < 0 ||
      tone >= n / 2)
    return -1;
  slot = seq % SOURCE_HISTORY;
  *re = state->points[(size_t)slot * n + 2 * tone];
  *im = state->points[(size_t)slot * n + 2 * tone + 1];
  return (tone >= 1 && tone <= n / 2 - 2) ? SOURCE_BITS : 0;
}

/* Distance from a transmitted point to the nearest decision boundary, in
   standard deviations of the equalized noise, at the line's worst loaded
   tone. Coefficients trained on an average of 2^log2_symbols symbols carry
   the average's noise times the data point over the training point, so we
   take the largest 16-QAM point for the data. */
double gmb_trn_decision_margin(int line, int log2_symbols, int *worst_tone) {
  const double largest_point_power = 18.0;
  const double rounding_power = 1.0 / 12.0;
  source_t *state;
  int n;
  int tone;
  int tap;
  double worst = HUGE_VAL;

  *worst_tone = -1;
  if (line < 0 || line >= GMB_M_LINES_MAX || !source[line].configured || log2_symbols < 0)
    return 0.0;
  state = &source[line];
  n = 1 << state->log2n;
  for (tone = 1; tone <= n / 2 - 2; tone++) {
    double gain_re = 0.0;
    double gain_im = 0.0;
    double gain_power;
    double training_power;
    double noise_power;
    double margin;
    for (tap = 0; tap < state->loop_taps; tap++) {
      gain_re += state->loop[tap] * cos(2.0 * GMB_PI * tone * tap / n);
      gain_im -= state->loop[tap] * sin(2.0 * GMB_PI * tone * tap / n);
    }
    gain_power = gain_re * gain_re + gain_im * gain_im;
    training_power = (double)state->training_points[2 * tone] * state->training_points[2 * tone] +
                     (double)state->training_points[2 * tone + 1] *
                         state->training_points[2 * tone + 1];

    /* per dimension, in grid units */
    noise_power = (state->sigma * state->sigma + rounding_power) /
                  (2.0 * SOURCE_SCALE * SOURCE_SCALE * gain_power) *
                  (1.0 + largest_point_power / ((double)(1 << log2_symbols) * training_power));
    margin = 1.0 / sqrt(noise_power);
    if (margin < worst) {
      worst = margin;
      *worst_tone = tone;
    }
  }
  return worst;
}
