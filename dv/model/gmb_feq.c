/* FEQ framing, data path and the expected demapper stream */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_model_int.h"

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

  int mode;
  int line;
  int log2n;
  int tone;
  int output;
  uint32_t slope;
  int slope_known;
  double *ideal_re;
  double *ideal_im;

  beat_t *beats;
  size_t beat_head;
  size_t beat_count;
  size_t beat_size;

  long dmp_seen;
} feq;

static struct {
  double signal[GMB_M_LINES_MAX][NOISE_SIZES][GMB_TONES_MAX];
  double noise[GMB_M_LINES_MAX][NOISE_SIZES][GMB_TONES_MAX];
} stats;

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

  if (feq.desc_count >= GMB_DESC_DEPTH) {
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
  while (feq.desc_count > 0) desc_pop();
  feq.desc_head = 0;
  feq.mode = RET_IDLE;
  feq.beat_head = 0;
  feq.beat_count = 0;
  feq.dmp_seen = 0;
  {
    int line;
    for (line = 0; line < GMB_M_LINES_MAX; line++) {
      gmb_m.line[line].rec_head = 0;
      gmb_m.line[line].rec_count = 0;
    }
  }
}

void gmb_feq_soft_reset(int line) { gmb_m.line[line].load_armed = 0; }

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

/* One processed tone */
static void process_tone(int yr, int yi, int flag, int last) {
  gmb_line_t *state = &gmb_m.line[feq.line];
  int tone = feq.tone;
  int word = tone / 8;
  beat_t beat;

  memset(&beat, 0, sizeof beat);
  beat.line = feq.line;
  beat.tone = tone;
  beat.flag = flag;
  beat.last = last;
  beat.log2n = feq.log2n;

  if (!state->load_known[state->load_bank][word]) {
    gmb_model_skip(GMB_SKIP_UNKNOWN_LOADING);
    beat_push(&beat);
    return;
  }
  beat.bits = (int)((state->load[state->load_bank][word] >> (4 * (tone % 8))) & 0xF);
  beat.known = KNOW_BITS;

  if (!state->coef_known[tone]) {
    gmb_model_skip(state->adapt_seen ? GMB_SKIP_ADAPT_COEF : GMB_SKIP_UNKNOWN_TABLE);
  } else if (!feq.slope_known) {
    gmb_model_skip(GMB_SKIP_TRACK_SLOPE);
  } else {
    int gain = state->gain[beat.bits];
    gmb_feq_tone(yr, yi, state->coef_re[tone], state->coef_im[tone], state->coef_exp[tone], gain,
                 feq.slope, tone, beat.bits, &beat.zr, &beat.zi, &beat.er, &beat.ei);
    beat.known |= KNOW_Z;

    if (feq.ideal_re && beat.bits > 0) {
      double scale = ldexp(1.0, -state->coef_exp[tone] - 10) * gain / 65536.0;
      double cr = state->coef_re[tone] * scale;
      double ci = state->coef_im[tone] * scale;
      double angle = 2.0 * GMB_PI * (double)((uint32_t)tone * feq.slope) / 4294967296.0;
      double ur = feq.ideal_re[tone] * cr - feq.ideal_im[tone] * ci;
      double ui = feq.ideal_re[tone] * ci + feq.ideal_im[tone] * cr;
      beat.ideal_re = ur * cos(angle) + ui * sin(angle);
      beat.ideal_im = ui * cos(angle) - ur * sin(angle);
      beat.noise = 1;
    }
  }
  beat_push(&beat);
}

/* First tone of a returned symbol */
static void start_symbol(int line, int tag) {
  int index;
  int found = -1;
  desc_t *desc;
  gmb_line_t *state;
  int gen = (tag >> 16) & GMB_GEN_MASK;
  int seq = tag & GMB_SEQ_MASK;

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
  free(feq.ideal_re);
  free(feq.ideal_im);
  feq.ideal_re = desc->ideal_re;
  feq.ideal_im = desc->ideal_im;
  desc->ideal_re = NULL;
  desc->ideal_im = NULL;
  desc_pop();

  if (gen != state->gen) {
    feq.mode = RET_DISCARD;
    return;
  }
  feq.mode = RET_PROCESS;
  feq.output = (tag & GMB_TAG_REF) == 0;
  if (!feq.output) return;

  if (state->load_armed && ((seq - state->load_target) & GMB_SEQ_MASK) < 0x8000) {
    state->load_bank ^= 1;
    state->load_armed = 0;
    gmb_irq_event(&state->irq[GMB_IRQ_LOAD_SWAPPED], state->irq[GMB_IRQ_LOAD_SWAPPED].clears);
  }
  take_record(line, gen, seq);
}

void gmb_m_fft_ret_beat(int line, int tuser, int re, int im, int last) {
  int half;

  if (feq.mode == RET_IDLE) {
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
    if (feq.output) process_tone(re, im, 1, 1);
    feq.mode = RET_IDLE;
    return;
  }
  if (feq.tone == half - 1) {
    if (feq.output) process_tone(re, im, 0, 1);
    if (last) {
      feq.mode = RET_IDLE;
    } else {
      gmb_m.sym_long_count = gmb_sat_inc(gmb_m.sym_long_count);
      gmb_irq_event(&gmb_m.girq[GMB_GIRQ_SYM_LONG], gmb_m.girq[GMB_GIRQ_SYM_LONG].clears);
      feq.mode = RET_DISCARD;
    }
    return;
  }
  if (feq.output) process_tone(re, im, 0, 0);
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
