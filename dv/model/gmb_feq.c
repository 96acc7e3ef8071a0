/* FEQ framing, data path and the expected demapper stream */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_model_int.h"
#include "gmb_train.h"

#define DESC_RING 64
#define NOISE_SIZES (GMB_M_LOG2N_MAX - GMB_M_LOG2N_MIN + 1)

enum { RET_IDLE, RET_PROCESS, RET_DISCARD };

enum {
  KNOW_BITS = 1,
  KNOW_Z = 2,
};

typedef struct {
  int line;
  int tag;
  int log2n;
  int epoch;
  double *ideal_re;
  double *ideal_im;
} desc_t;

typedef struct {
  int line;
  int tone;
  int bits;
  int flag;
  int last;
  int zr;
  int zi;
  int er;
  int ei;
  int known;
  int noise;
  int log2n;
  double ideal_re;
  double ideal_im;
} beat_t;

static struct {
  desc_t desc[DESC_RING];
  int desc_head;
  int desc_count;
  int waiting_retire;

  int mode;
  int line;
  int log2n;
  int tone;
  int output;
  uint32_t slope;
  int slope_known;
  double *ideal_re;
  double *ideal_im;

  /* what the current symbol does besides equalizing */
  int adapt;
  int step;
  int epower;
  int epower_first;
  int epower_last;
  int train;
  int train_first;
  int train_ref;

  beat_t *beats;
  size_t beat_head;
  size_t beat_count;
  size_t beat_size;

  long dmp_seen;
} feq;

static struct {
  double signal[GMB_M_LINES_MAX][NOISE_SIZES][GMB_TONES_MAX];
  double noise[GMB_M_LINES_MAX][NOISE_SIZES][GMB_TONES_MAX];
  long beats[NOISE_SIZES];
} stats;

/* Adaptation and training arithmetic */
int gmb_bitlen(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

static uint64_t magnitude(int64_t value) {
  return value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
}

/* value x 2^shift, an arithmetic right shift for a negative shift */
static int64_t scale_pow2(int64_t value, int shift) {
  if (shift >= 0) return value * ((int64_t)1 << shift);
  return value >> -shift;
}

void gmb_lms_update(gmb_coef_t *coef, int er, int ei, int dr, int di, int step) {
  int64_t pr = (int64_t)er * dr + (int64_t)ei * di;
  int64_t pi = (int64_t)ei * dr - (int64_t)er * di;
  int shift = gmb_bitlen((uint64_t)(dr * dr + di * di)) + step - 2;
  int64_t cr = coef->re >> GMB_COEF_GUARD_BITS;
  int64_t ci = coef->im >> GMB_COEF_GUARD_BITS;
  int64_t gr = cr * pr - ci * pi;
  int64_t gi = cr * pi + ci * pr;
  int64_t xr = gmb_sat(coef->re - gmb_rs(gr, shift), GMB_COEF_EXT_WIDTH);
  int64_t xi = gmb_sat(coef->im - gmb_rs(gi, shift), GMB_COEF_EXT_WIDTH);
  uint64_t mr = magnitude(xr >> GMB_COEF_GUARD_BITS);
  uint64_t mi = magnitude(xi >> GMB_COEF_GUARD_BITS);
  uint64_t largest = mr > mi ? mr : mi;

  /* renormalize to keep the 18-bit view between 2^14 and 2^16 */
  if (largest >= (1u << 16) && coef->exp > 0) {
    xr = gmb_rs(xr, 1);
    xi = gmb_rs(xi, 1);
    coef->exp--;
  } else if (largest < (1u << 14) && coef->exp < GMB_COEF_EXP_MAX) {
    xr *= 2;
    xi *= 2;
    coef->exp++;
  }
  coef->re = xr;
  coef->im = xi;
}

int gmb_train_seed(int index) {
  return (int)((((int64_t)1 << 27) + 513 + 2 * index) / (1026 + 4 * index));
}

/* Initial coefficient of one tone: 0 when written, 1 zeroed and counted, 2 zeroed */
int gmb_train_coef(int64_t sum_re, int64_t sum_im, int xr, int xi, int log2_symbols,
                   uint32_t scale_reg, gmb_coef_t *coef) {
  int64_t mantissa = (int64_t)GMB_FIELD_GET(scale_reg, GMB_FEQ_SCALE_MANTISSA);
  int exponent = gmb_sext(GMB_FIELD_GET(scale_reg, GMB_FEQ_SCALE_EXPONENT), 6);
  int n = gmb_bitlen(magnitude(sum_re) | magnitude(sum_im));
  int64_t yr;
  int64_t yi;
  int64_t power;
  int64_t nr;
  int64_t ni;
  int q;
  int64_t qn;
  int64_t r0;
  int64_t v;
  int64_t r1;
  int64_t k_full;
  int r;
  int k;
  int64_t kn;
  int64_t wr;
  int64_t wi;
  int f;
  int e;

  coef->re = 0;
  coef->im = 0;
  coef->exp = 0;
  if (n == 0) return 1;

  yr = scale_pow2(sum_re, 17 - n);
  yi = scale_pow2(sum_im, 17 - n);
  power = yr * yr + yi * yi;
  nr = (int64_t)xr * yr + (int64_t)xi * yi;
  ni = (int64_t)xi * yr - (int64_t)xr * yi;

  /* reciprocal of the normalized power: seed, then one Newton step */
  q = gmb_bitlen((uint64_t)power);
  qn = scale_pow2(power, 18 - q);
  r0 = gmb_train_seed((int)((qn >> 9) & 255));
  v = (((int64_t)1 << 35) - qn * r0) >> 17;
  r1 = (r0 * v) >> 17;

  k_full = r1 * mantissa;
  k = gmb_bitlen(magnitude(nr) | magnitude(ni));
  if (k == 0 || k_full == 0) return 2;
  r = gmb_bitlen((uint64_t)k_full);
  kn = scale_pow2(k_full, 17 - r);
  nr = scale_pow2(nr, 17 - k);
  ni = scale_pow2(ni, 17 - k);

  wr = nr * kn;
  wi = ni * kn;
  f = gmb_bitlen(magnitude(wr) | magnitude(wi));
  e = 65 + n + q - log2_symbols - exponent - r - k - f;
  if (e < 0) return 1;
  if (e > GMB_COEF_EXP_MAX) return 2;
  coef->re = scale_pow2(wr, 16 - f) * ((int64_t)1 << GMB_COEF_GUARD_BITS);
  coef->im = scale_pow2(wi, 16 - f) * ((int64_t)1 << GMB_COEF_GUARD_BITS);
  coef->exp = e;
  return 0;
}

/* Writes by the FEQ keep the old value for reads that may still see it */
static void coef_write(gmb_line_t *state, int tone, const gmb_coef_t *value, int known) {
  state->coef_prev[tone] = state->coef[tone];
  state->coef_prev_known[tone] = state->coef_known[tone];
  state->coef_recent[tone] = 1;
  if (known) state->coef[tone] = *value;
  state->coef_known[tone] = (uint8_t)(known != 0);
}

static void acc_write(gmb_line_t *state, int tone, int64_t a, int64_t b, int known) {
  state->acc_prev[tone] = state->acc[tone];
  state->acc_prev_known[tone] = state->acc_known[tone];
  state->acc_recent[tone] = 1;
  state->acc[tone].a = a;
  state->acc[tone].b = b;
  state->acc_known[tone] = (uint8_t)(known != 0);
}

/* Descriptor FIFO */
static void desc_free(desc_t *desc) {
  free(desc->ideal_re);
  free(desc->ideal_im);
  desc->ideal_re = NULL;
  desc->ideal_im = NULL;
}

static desc_t *desc_at(int index) { return &feq.desc[(feq.desc_head + index) % DESC_RING]; }

static void desc_pop(void) {
  desc_free(desc_at(0));
  feq.desc_head = (feq.desc_head + 1) % DESC_RING;
  feq.desc_count--;
}

void gmb_feq_push_desc(int line, int tag, int log2n, int epoch, const gmb_sym_t *sym) {
  desc_t *desc;

  /* the FEQ retires descriptors while the first tone of their symbol waits */
  if (feq.desc_count - feq.waiting_retire >= GMB_DESC_DEPTH) {
    gmb_model_error("FFT out: a ninth symbol started with %d descriptors outstanding",
                    feq.desc_count);
    if (feq.desc_count == DESC_RING) desc_pop();
  }
  desc = desc_at(feq.desc_count);
  feq.desc_count++;
  desc->line = line;
  desc->tag = tag;
  desc->log2n = log2n;
  desc->epoch = epoch;
  desc->ideal_re = NULL;
  desc->ideal_im = NULL;

  /* spectrum of the exact TEQ output, for the noise path */
  if (sym && !sym->ref && sym->log2n == log2n) {
    int n = 1 << log2n;
    double *zero = GMB_ALLOC(double, n);
    desc->ideal_re = GMB_ALLOC(double, n);
    desc->ideal_im = GMB_ALLOC(double, n);
    if (!zero || !desc->ideal_re || !desc->ideal_im) abort();
    gmb_fft_double(log2n, sym->exact, zero, desc->ideal_re, desc->ideal_im, 0);
    free(zero);
  }
}

/* Timing records */
void gmb_feq_add_record(int line, int gen, int seq, uint32_t slope, int known) {
  gmb_line_t *state = &gmb_m.line[line];
  int slot;

  /* the oldest record is stale by now if the store is this full */
  if (state->rec_count == 64) {
    state->rec_head = (state->rec_head + 1) % 64;
    state->rec_count--;
  }
  slot = (state->rec_head + state->rec_count) % 64;
  state->rec[slot].gen = gen;
  state->rec[slot].seq = seq;
  state->rec[slot].slope = slope;
  state->rec[slot].known = known;
  state->rec_count++;
}

static void take_record(int line, int gen, int seq) {
  gmb_line_t *state = &gmb_m.line[line];

  while (state->rec_count > 0) {
    int slot = state->rec_head;
    int distance = (state->rec[slot].seq - seq) & GMB_SEQ_MASK;

    if (state->rec[slot].gen != gen || distance >= 0x8000) {
      state->rec_head = (slot + 1) % 64;
      state->rec_count--;
      continue;
    }
    if (distance == 0) {
      feq.slope = state->rec[slot].slope;
      feq.slope_known = state->rec[slot].known;
      state->rec_head = (slot + 1) % 64;
      state->rec_count--;
      return;
    }
    feq.slope = 0;
    feq.slope_known = 1;
    gmb_m.rec_missing_count = gmb_sat_inc(gmb_m.rec_missing_count);
    gmb_irq_event(&gmb_m.girq[GMB_GIRQ_REC_MISSING], gmb_m.girq[GMB_GIRQ_REC_MISSING].clears);
    return;
  }

  /* the block would wait for the tracker, whose slope the model cannot know */
  feq.slope = 0;
  feq.slope_known = 0;
}

/* Reset */
void gmb_feq_reset(void) {
  int line;

  while (feq.desc_count > 0) desc_pop();
  feq.desc_head = 0;
  feq.waiting_retire = 0;
  feq.mode = RET_IDLE;
  feq.beat_head = 0;
  feq.beat_count = 0;
  feq.dmp_seen = 0;
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    gmb_line_t *state = &gmb_m.line[line];
    state->rec_head = 0;
    state->rec_count = 0;
    state->acc_sums = 0;
    state->train_busy = 0;
    state->train_averaged = 0;
    state->train_symbols = 0;
    state->train_zero_count = 0;
    state->train_unsure = 0;
    state->epower_busy = 0;
    state->epower_symbols = 0;
    state->epower_unsure = 0;
    state->adapt_recent = 0;
  }
}

/* Training and error power end without an event. Tones of the line's symbol in
   progress may or may not still add, so its sums or powers become unknown. */
void gmb_feq_soft_reset(int line) {
  gmb_line_t *state = &gmb_m.line[line];

  state->load_armed = 0;
  if (feq.mode == RET_PROCESS && feq.line == line && (feq.epower || feq.train || feq.train_ref)) {
    memset(state->acc_known, 0, sizeof state->acc_known);
    if (feq.train_ref) memset(state->coef_known, 0, sizeof state->coef_known);
    state->train_zero_count = -1;
    feq.epower = 0;
    feq.epower_last = 0;
    feq.train = 0;
    feq.train_ref = 0;
  }
  state->train_busy = 0;
  state->train_averaged = 0;
  state->epower_busy = 0;
}

/* Everything the FEQ started has been written */
void gmb_feq_quiescent(void) {
  int line;
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    gmb_line_t *state = &gmb_m.line[line];
    memset(state->coef_recent, 0, sizeof state->coef_recent);
    memset(state->acc_recent, 0, sizeof state->acc_recent);
    state->train_unsure = 0;
    state->epower_unsure = 0;
    state->adapt_recent = (state->ctrl & GMB_CTRL_ADAPT_MASK) != 0;
  }
}

/* COEF_BUSY as far as the model can tell: 1, 0, or -1 for either */
int gmb_feq_coef_busy(int line) {
  gmb_line_t *state = &gmb_m.line[line];

  if (gmb_m.quiescent) return state->train_busy && state->train_averaged;
  if (state->train_busy && state->train_averaged && !state->train_unsure) return 1;
  if (state->adapt_recent || state->train_busy || state->train_unsure || state->epower_busy ||
      state->epower_unsure)
    return -1;
  return 0;
}

/* Expected demapper beats */
static void beat_push(const beat_t *beat) {
  if (feq.beat_count == feq.beat_size) {
    size_t size = feq.beat_size ? 2 * feq.beat_size : 4096;
    beat_t *grown = GMB_ALLOC(beat_t, size);
    size_t index;
    if (!grown) abort();
    for (index = 0; index < feq.beat_count; index++)
      grown[index] = feq.beats[(feq.beat_head + index) % feq.beat_size];
    free(feq.beats);
    feq.beats = grown;
    feq.beat_head = 0;
    feq.beat_size = size;
  }
  feq.beats[(feq.beat_head + feq.beat_count) % feq.beat_size] = *beat;
  feq.beat_count++;
}

/* One tone of a data symbol */
static void process_tone(int yr, int yi, int flag, int last) {
  gmb_line_t *state = &gmb_m.line[feq.line];
  int tone = feq.tone;
  int word = tone / 8;
  int z_known = 0;
  int dr = 0;
  int di = 0;
  beat_t beat;

  memset(&beat, 0, sizeof beat);
  beat.line = feq.line;
  beat.tone = tone;
  beat.flag = flag;
  beat.last = last;
  beat.log2n = feq.log2n;

  if (!state->load_known[state->load_bank][word]) {
    gmb_model_skip(GMB_SKIP_UNKNOWN_LOADING);
  } else {
    beat.bits = (int)((state->load[state->load_bank][word] >> (4 * (tone % 8))) & 0xF);
    beat.known = KNOW_BITS;

    if (!state->coef_known[tone]) {
      gmb_model_skip(GMB_SKIP_UNKNOWN_TABLE);
    } else if (!feq.slope_known) {
      gmb_model_skip(GMB_SKIP_TRACK_SLOPE);
    } else {
      const gmb_coef_t *coef = &state->coef[tone];
      int cr = (int)(coef->re >> GMB_COEF_GUARD_BITS);
      int ci = (int)(coef->im >> GMB_COEF_GUARD_BITS);
      int gain = state->gain[beat.bits];
      gmb_feq_tone(yr, yi, cr, ci, coef->exp, gain, feq.slope, tone, beat.bits, &beat.zr, &beat.zi,
                   &beat.er, &beat.ei);
      beat.known |= KNOW_Z;
      z_known = 1;
      if (beat.bits > 0) gmb_slice(beat.zr, beat.zi, beat.bits, &dr, &di);

      if (feq.ideal_re && beat.bits > 0) {
        double scale = ldexp(1.0, -coef->exp - 10) * gain / 65536.0;
        double angle = 2.0 * GMB_PI * (double)((uint32_t)tone * feq.slope) / 4294967296.0;
        double ur = (feq.ideal_re[tone] * cr - feq.ideal_im[tone] * ci) * scale;
        double ui = (feq.ideal_re[tone] * ci + feq.ideal_im[tone] * cr) * scale;
        beat.ideal_re = ur * cos(angle) + ui * sin(angle);
        beat.ideal_im = ui * cos(angle) - ur * sin(angle);
        beat.noise = 1;
      }
    }
  }
  beat_push(&beat);

  /* LMS on loaded tones */
  if (feq.adapt && (!(beat.known & KNOW_BITS) || beat.bits > 0)) {
    gmb_coef_t updated = state->coef[tone];
    if (z_known) gmb_lms_update(&updated, beat.er, beat.ei, dr, di, feq.step);
    coef_write(state, tone, &updated, z_known);
  }

  /* error power, saturating at 48 bits */
  if (feq.epower) {
    int64_t power = (int64_t)beat.er * beat.er + (int64_t)beat.ei * beat.ei;
    int known = z_known || ((beat.known & KNOW_BITS) && beat.bits == 0);
    int64_t total = power;
    if (!feq.epower_first) {
      known = known && state->acc_known[tone] && state->acc[tone].kind == GMB_ACC_POWER;
      total = known ? state->acc[tone].a + power : 0;
      if (total > GMB_EPOWER_MAX) total = GMB_EPOWER_MAX;
    }
    acc_write(state, tone, total, 0, known);
    state->acc[tone].kind = GMB_ACC_POWER;
  }

  /* training sums of the received tone */
  if (feq.train) {
    int known = 1;
    int64_t sum_re = yr;
    int64_t sum_im = yi;
    if (!feq.train_first) {
      known = state->acc_known[tone] && state->acc[tone].kind == GMB_ACC_SUMS;
      sum_re += state->acc[tone].a;
      sum_im += state->acc[tone].b;
    }
    acc_write(state, tone, sum_re, sum_im, known);
    state->acc[tone].kind = GMB_ACC_SUMS;
  }
}

/* One tone of the reference symbol that ends a line's training */
static void train_tone(int xr, int xi) {
  gmb_line_t *state = &gmb_m.line[feq.line];
  int tone = feq.tone;
  gmb_coef_t coef;
  int known = state->acc_known[tone] && state->acc[tone].kind == GMB_ACC_SUMS;
  int outcome = 2;

  memset(&coef, 0, sizeof coef);
  if (known)
    outcome = gmb_train_coef(state->acc[tone].a, state->acc[tone].b, xr, xi,
                             (int)GMB_FIELD_GET(state->feq_train, GMB_FEQ_TRAIN_LOG2_SYMBOLS),
                             state->feq_scale, &coef);
  else
    state->train_zero_count = -1;
  coef_write(state, tone, &coef, known);
  if (outcome == 1 && state->train_zero_count >= 0) state->train_zero_count++;
}

/* Last tone of a processed symbol */
static void finish_symbol(void) {
  gmb_line_t *state = &gmb_m.line[feq.line];
  int unsure = !gmb_m.quiescent;

  if (feq.epower_last) {
    state->epower_busy = 0;
    state->epower_unsure = unsure;
    gmb_irq_event(&state->irq[GMB_IRQ_EPOWER_DONE], state->irq[GMB_IRQ_EPOWER_DONE].clears);
  }
  if (feq.train) {
    int needed = 1 << GMB_FIELD_GET(state->feq_train, GMB_FEQ_TRAIN_LOG2_SYMBOLS);
    if (state->train_symbols >= needed) {
      state->train_averaged = 1;
      state->train_unsure = unsure;
      gmb_train_feq_averaged(feq.line);
    }
  }
  if (feq.train_ref) {
    state->train_busy = 0;
    state->train_averaged = 0;
    state->train_unsure = unsure;
    gmb_irq_event(&state->irq[GMB_IRQ_TRAIN_DONE], state->irq[GMB_IRQ_TRAIN_DONE].clears);
    gmb_train_feq_trained(feq.line);
  }
  feq.epower = 0;
  feq.epower_last = 0;
  feq.train = 0;
  feq.train_ref = 0;
  feq.adapt = 0;
}

/* What a data symbol does besides equalizing, fixed when the FEQ starts it */
static void symbol_duties(gmb_line_t *state, int epoch) {
  int window = 1 << GMB_FIELD_GET(state->feq_epower, GMB_FEQ_EPOWER_LOG2_SYMBOLS);
  int average = 1 << GMB_FIELD_GET(state->feq_train, GMB_FEQ_TRAIN_LOG2_SYMBOLS);
  int train_epoch = (int)GMB_FIELD_GET(state->feq_train, GMB_FEQ_TRAIN_EPOCH);

  feq.adapt = (state->ctrl & GMB_CTRL_ADAPT_MASK) != 0;
  feq.step = (int)GMB_FIELD_GET(state->feq_adapt, GMB_FEQ_ADAPT_STEP);
  if (feq.adapt) state->adapt_recent = 1;

  feq.epower = state->epower_busy && state->epower_symbols < window;
  if (feq.epower) {
    feq.epower_first = state->epower_symbols == 0;
    state->epower_symbols++;
    feq.epower_last = state->epower_symbols == window;
  }

  feq.train = state->train_busy && !state->train_averaged && epoch == train_epoch &&
              state->train_symbols < average;
  if (feq.train) {
    feq.train_first = state->train_symbols == 0;
    state->train_symbols++;
  }
}

/* First tone of a returned symbol */
static void start_symbol(int line, int tag) {
  int index;
  int found = -1;
  int epoch;
  desc_t *desc;
  gmb_line_t *state;
  int gen = (tag >> 16) & GMB_GEN_MASK;
  int seq = tag & GMB_SEQ_MASK;
  int swapped = 0;

  for (index = 0; index < feq.desc_count; index++)
    if (desc_at(index)->line == line && desc_at(index)->tag == tag) {
      found = index;
      break;
    }

  if (found < 0) {
    gmb_m.sym_unmatched_count = gmb_sat_inc(gmb_m.sym_unmatched_count);
    gmb_irq_event(&gmb_m.girq[GMB_GIRQ_SYM_UNMATCHED], gmb_m.girq[GMB_GIRQ_SYM_UNMATCHED].clears);
    feq.mode = RET_DISCARD;
    return;
  }
  for (index = 0; index < found; index++) {
    gmb_m.desc_skipped_count = gmb_sat_inc(gmb_m.desc_skipped_count);
    gmb_irq_event(&gmb_m.girq[GMB_GIRQ_DESC_SKIPPED], gmb_m.girq[GMB_GIRQ_DESC_SKIPPED].clears);
    desc_pop();
  }

  desc = desc_at(0);
  state = &gmb_m.line[line];
  feq.line = line;
  feq.log2n = desc->log2n;
  feq.tone = 0;
  epoch = desc->epoch;
  free(feq.ideal_re);
  free(feq.ideal_im);
  feq.ideal_re = desc->ideal_re;
  feq.ideal_im = desc->ideal_im;
  desc->ideal_re = NULL;
  desc->ideal_im = NULL;
  desc_pop();

  feq.adapt = 0;
  feq.epower = 0;
  feq.epower_last = 0;
  feq.train = 0;
  feq.train_ref = 0;
  if (gen != state->gen) {
    feq.mode = RET_DISCARD;
    return;
  }
  feq.mode = RET_PROCESS;
  feq.output = (tag & GMB_TAG_REF) == 0;
  if (!feq.output) {
    feq.train_ref = state->train_busy && state->train_averaged;
    return;
  }

  if (state->load_armed && ((seq - state->load_target) & GMB_SEQ_MASK) < 0x8000) {
    state->load_bank ^= 1;
    state->load_armed = 0;
    swapped = 1;
    gmb_irq_event(&state->irq[GMB_IRQ_LOAD_SWAPPED], state->irq[GMB_IRQ_LOAD_SWAPPED].clears);
  }
  take_record(line, gen, seq);
  symbol_duties(state, epoch);
  if (swapped) gmb_train_feq_swapped(line);
}

static void tone_of_symbol(int re, int im, int flag, int last) {
  if (feq.output)
    process_tone(re, im, flag, last);
  else if (feq.train_ref)
    train_tone(re, im);
}

/* A first tone waiting at the return port, before it is accepted */
void gmb_m_fft_ret_wait(int line, int tuser) {
  int tag = tuser & GMB_TAG_MASK;
  int index;

  if (feq.mode != RET_IDLE) return;
  feq.waiting_retire = 0;
  for (index = 0; index < feq.desc_count; index++)
    if (desc_at(index)->line == line && desc_at(index)->tag == tag) {
      feq.waiting_retire = index + 1;
      break;
    }
}

void gmb_m_fft_ret_beat(int line, int tuser, int re, int im, int last) {
  int half;

  if (feq.mode == RET_IDLE) {
    feq.waiting_retire = 0;
    if (!gmb_line_valid(line)) {
      /* a line the build lacks has no descriptor, so the symbol is unmatched */
      line = -1;
    }
    start_symbol(line, tuser & GMB_TAG_MASK);
  }

  if (feq.mode == RET_DISCARD) {
    if (last) feq.mode = RET_IDLE;
    return;
  }

  half = 1 << (feq.log2n - 1);
  if (last && feq.tone < half - 1) {
    gmb_m.sym_short_count = gmb_sat_inc(gmb_m.sym_short_count);
    gmb_irq_event(&gmb_m.girq[GMB_GIRQ_SYM_SHORT], gmb_m.girq[GMB_GIRQ_SYM_SHORT].clears);
    tone_of_symbol(re, im, 1, 1);
    finish_symbol();
    feq.mode = RET_IDLE;
    return;
  }
  if (feq.tone == half - 1) {
    tone_of_symbol(re, im, 0, 1);
    finish_symbol();
    if (last) {
      feq.mode = RET_IDLE;
    } else {
      gmb_m.sym_long_count = gmb_sat_inc(gmb_m.sym_long_count);
      gmb_irq_event(&gmb_m.girq[GMB_GIRQ_SYM_LONG], gmb_m.girq[GMB_GIRQ_SYM_LONG].clears);
      feq.mode = RET_DISCARD;
    }
    return;
  }
  tone_of_symbol(re, im, 0, 0);
  feq.tone++;
}

/* Demapper port */
int gmb_m_dmp_beat(int line, int tuser, int zr, int zi, int er, int ei, int last) {
  beat_t *beat;
  int bits = tuser & 0xF;
  int flag = (tuser >> 4) & 1;
  int tone = (tuser >> 5) & 0x1FFF;
  int wrong = 0;

  feq.dmp_seen++;
  if (feq.beat_count == 0) {
    gmb_model_error("demapper: unexpected beat line %d tone %d", line, tone);
    return 1;
  }
  beat = &feq.beats[feq.beat_head];
  feq.beat_head = (feq.beat_head + 1) % feq.beat_size;
  feq.beat_count--;

  zr = gmb_sext((uint32_t)zr, 20);
  zi = gmb_sext((uint32_t)zi, 20);
  er = gmb_sext((uint32_t)er, 16);
  ei = gmb_sext((uint32_t)ei, 16);
  last = last != 0;

  if (line != beat->line || tone != beat->tone || flag != beat->flag || last != beat->last)
    wrong = 1;
  if ((beat->known & KNOW_BITS) && bits != beat->bits) wrong = 1;
  if ((beat->known & KNOW_Z) &&
      (zr != beat->zr || zi != beat->zi || er != beat->er || ei != beat->ei))
    wrong = 1;
  gmb_m.checks++;

  if (wrong) {
    gmb_model_error(
        "demapper: line %d tone %d bits %d flag %d last %d Z (%d, %d) E (%d, %d); expected line "
        "%d tone %d bits %d flag %d last %d Z (%d, %d) E (%d, %d)%s",
        line, tone, bits, flag, last, zr, zi, er, ei, beat->line, beat->tone, beat->bits,
        beat->flag, beat->last, beat->zr, beat->zi, beat->er, beat->ei,
        (beat->known & KNOW_Z) ? "" : " (Z, E not predicted)");
    return 1;
  }

  if (beat->noise) {
    double dr = zr / 1024.0 - beat->ideal_re;
    double di = zi / 1024.0 - beat->ideal_im;
    int size = beat->log2n - GMB_M_LOG2N_MIN;
    stats.signal[line][size][tone] += beat->ideal_re * beat->ideal_re + beat->ideal_im * beat->ideal_im;
    stats.noise[line][size][tone] += dr * dr + di * di;
    stats.beats[size]++;
  }
  return 0;
}

int gmb_feq_final(void) {
  int errors = 0;

  if (feq.beat_count > 0) {
    beat_t *beat = &feq.beats[feq.beat_head];
    gmb_model_error("demapper: %lu expected beats never seen, first line %d tone %d",
                    (unsigned long)feq.beat_count, beat->line, beat->tone);
    errors++;
  }
  printf("gmb_model: %ld demapper beats, %u descriptors skipped, %u returned symbols unmatched, "
         "%u short, %u long, %u without a record\n",
         feq.dmp_seen, gmb_m.desc_skipped_count, gmb_m.sym_unmatched_count, gmb_m.sym_short_count,
         gmb_m.sym_long_count, gmb_m.rec_missing_count);
  return errors;
}

/* Implementation noise */
void gmb_noise_reset(void) { memset(&stats, 0, sizeof stats); }

/* Demapper beats that entered the figures, so a test can tell that every loaded tone was measured */
int gmb_noise_beats(int log2n) {
  int size = log2n - GMB_M_LOG2N_MIN;
  if (size < 0 || size >= NOISE_SIZES) return 0;
  return (int)stats.beats[size];
}

double gmb_noise_worst_db(int log2n) {
  double worst = 999.0;
  int line;
  int tone;
  int size = log2n - GMB_M_LOG2N_MIN;

  if (size < 0 || size >= NOISE_SIZES) return worst;
  for (line = 0; line < GMB_M_LINES_MAX; line++)
    for (tone = 0; tone < GMB_TONES_MAX; tone++) {
      double signal = stats.signal[line][size][tone];
      double noise = stats.noise[line][size][tone];
      double ratio;
      if (signal <= 0.0) continue;
      ratio = noise > 0.0 ? 10.0 * log10(signal / noise) : 300.0;
      if (ratio < worst) worst = ratio;
    }
  return worst;
}
