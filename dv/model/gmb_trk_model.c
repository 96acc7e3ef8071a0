/* Pilot tracker reference model, pilot line and closed-loop runner */

#include "gmb_trk_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

typedef __int128 wide_t;

#define COEF_ITERATIONS 40
#define PHASE_ITERATIONS 32
#define CORDIC_GAIN 0x9B74EDA8436LL
#define STATE_LIMIT ((int64_t)1 << 49)
#define TIMING_LIMIT ((int64_t)1 << 27)
#define ONE_SAMPLE ((int64_t)1 << 20)
#define HALF_SAMPLE ((int64_t)1 << 19)
#define REQUEST_MARGIN (HALF_SAMPLE + ((int64_t)1 << 16))
#define CAPTURE_SUM_BITS 37
#define CAPTURE_LOG2_MAX 5
#define MIX_ONE 256
#define SEQ_HALF 0x8000
#define SEQ_MASK 0xFFFF
#define REQUEST_APPLY_DISTANCE 2
#define ARM_PERIODS 2

/* Angles atan(2^-i) in 2^-48 turns */
static const int64_t trk_atan[COEF_ITERATIONS] = {
    0x200000000000, 0x12E4051D9DF3, 0x09FB385B5EE4, 0x051111D41DDE, 0x028B0D430E59,
    0x0145D7E15904, 0x00A2F61E5C28, 0x00517C5511D4, 0x0028BE5346D1, 0x00145F2EBB31,
    0x000A2F980092, 0x000517CC14A8, 0x00028BE60CE0, 0x000145F306C1, 0x0000A2F9836B,
    0x0000517CC1B7, 0x000028BE60DC, 0x0000145F306E, 0x00000A2F9837, 0x00000517CC1B,
    0x0000028BE60E, 0x00000145F307, 0x000000A2F983, 0x000000517CC2, 0x00000028BE61,
    0x000000145F30, 0x0000000A2F98, 0x0000000517CC, 0x000000028BE6, 0x0000000145F3,
    0x00000000A2FA, 0x00000000517D, 0x0000000028BE, 0x00000000145F, 0x000000000A30,
    0x000000000518, 0x00000000028C, 0x000000000146, 0x0000000000A3, 0x000000000051};

/* Codes of STATUS.GEAR */
enum { GEAR_IDLE, GEAR_WAIT, GEAR_ACQUISITION, GEAR_CAPTURE, GEAR_WIDE, GEAR_NARROW };

typedef struct {
  int valid;
  int64_t cos36;
  int64_t sin36;
  int64_t recip;
  int64_t s1;
  int64_t s2;
  int64_t bin_re;
  int64_t bin_im;
  uint32_t ref;
  uint32_t phase;
  int32_t error;
  int64_t capture_sum;
} trk_pilot_t;

typedef struct {
  uint32_t reg[GMB_TRK_WORDS];
  int enable;
  int track;
  int frame_log2n;
  int job_log2n;
  trk_pilot_t pilot[GMB_TRK_PILOTS];

  int gear;
  int arm;
  int gear_count;
  int averaged;
  int start_part;
  int locked;
  int lock_count;
  int loss_count;
  int symbols;
  int64_t timing;
  int64_t freq;
  int word;
  int pending;
  int request_seq;
  int stuff_held;
  int loop_gen;
  int loop_log2n;

  int sym_open;
  int sym_broken;
  int sym_gen;
  int sym_log2n;
  int sym_move;
  int sym_reref;
  int sym_seq;
  int sym_part;

  int timing_known;
  int timing_seq;
  int start_known;
  int start_seq;
  int start_move;

  int done_measured;
  int done_gear;
  int done_capture_first;
  int done_move;
  int done_out;
} trk_line_t;

static trk_line_t trk_lines[GMB_TRK_LINES_MAX];
static int trk_num_lines = 1;
static int trk_error_count;
static int64_t trk_peak;

/* Helpers of the specification */
static int64_t trk_rs(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static wide_t trk_rs_wide(wide_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((wide_t)1 << (shift - 1))) >> shift;
}

static int64_t trk_sat(int64_t value, int width) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

static int64_t trk_clamp(int64_t value, int64_t limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

static int32_t trk_wrap32(int64_t value) { return (int32_t)(uint32_t)(uint64_t)value; }

static int trk_sext(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  uint32_t field = value & ((1u << width) - 1);
  return (int)((field ^ sign) - sign);
}

static int trk_seq_later(int a, int b) {
  int diff = (a - b) & SEQ_MASK;
  return diff != 0 && diff < SEQ_HALF;
}

/* Coefficient job */
void gmb_trk_coef(int log2n, int k, long long *cos36, long long *sin36) {
  int64_t angle = (int64_t)k << (14 - log2n);
  int negate = 0;
  int64_t x = CORDIC_GAIN;
  int64_t y = 0;
  int64_t z;

  if (angle > 4096) {
    angle = 8192 - angle;
    negate = 1;
  }
  z = angle << 34;
  for (int i = 0; i < COEF_ITERATIONS; i++) {
    int64_t x_old = x;
    int64_t y_old = y;
    if (z >= 0) {
      x = x_old - (y_old >> i);
      y = y_old + (x_old >> i);
      z -= trk_atan[i];
    } else {
      x = x_old + (y_old >> i);
      y = y_old - (x_old >> i);
      z += trk_atan[i];
    }
  }
  *cos36 = trk_rs(x, 8);
  *sin36 = trk_rs(y, 8);
  if (negate) *cos36 = -*cos36;
}

long long gmb_trk_recip(int k) {
  if (k <= 0) return 0;
  return ((int64_t)1 << 40) / k;
}

/* Goertzel recursion and bins */
static void trk_step(int64_t *s1, int64_t *s2, int64_t cos36, int value) {
  int64_t next = value + (int64_t)trk_rs_wide((wide_t)cos36 * *s1, 35) - *s2;
  int64_t magnitude = next < 0 ? -next : next;

  if (magnitude > trk_peak) trk_peak = magnitude;
  if (magnitude >= STATE_LIMIT) {
    printf("gmb_trk_model: ERROR Goertzel state %lld does not fit 50 bits\n", (long long)next);
    trk_error_count++;
  }
  *s2 = *s1;
  *s1 = next;
}

static void trk_bin(int64_t s1, int64_t s2, int64_t cos36, int64_t sin36, int64_t *re,
                    int64_t *im) {
  *re = (int64_t)trk_rs_wide((wide_t)cos36 * s1, 36) - s2;
  *im = (int64_t)trk_rs_wide((wide_t)sin36 * s1, 36);
}

void gmb_trk_bins(int log2n, int k, const int *samples, long long *re, long long *im) {
  long long cos36;
  long long sin36;
  int64_t s1 = 0;
  int64_t s2 = 0;
  int64_t bin_re;
  int64_t bin_im;

  gmb_trk_coef(log2n, k, &cos36, &sin36);
  for (int n = 0; n < (1 << log2n); n++) trk_step(&s1, &s2, cos36, samples[n]);
  trk_bin(s1, s2, cos36, sin36, &bin_re, &bin_im);
  *re = bin_re;
  *im = bin_im;
}

long long gmb_trk_state_peak(void) {
  long long peak = trk_peak;
  trk_peak = 0;
  return peak;
}

/* Phase of a bin in 2^-32 turn */
int gmb_trk_phase(long long re, long long im) {
  int64_t x;
  int64_t y;
  int64_t z;

  if (re == 0 && im == 0) return 0;
  if (re < 0) {
    x = -re;
    y = -im;
    z = (int64_t)1 << 31;
  } else {
    x = re;
    y = im;
    z = 0;
  }
  x *= 256;
  y *= 256;
  for (int i = 0; i < PHASE_ITERATIONS; i++) {
    int64_t x_old = x;
    int64_t y_old = y;
    int64_t step = trk_rs(trk_atan[i], 16);
    if (y_old >= 0) {
      x = x_old + (y_old >> i);
      y = y_old - (x_old >> i);
      z += step;
    } else {
      x = x_old - (y_old >> i);
      y = y_old + (x_old >> i);
      z -= step;
    }
  }
  return trk_wrap32(z);
}

/* Phase of a window delay of timing samples (2^-20) at tone k */
static uint32_t trk_delay_phase(int64_t timing, int k, int log2n) {
  return (uint32_t)(uint64_t)trk_rs(timing * k * 4096, log2n);
}

/* Registers */
static const uint32_t trk_reset[GMB_TRK_WORDS] = {
    [GMB_TRK_REG_GEAR] = 0x2010,      [GMB_TRK_REG_MIX] = 51,
    [GMB_TRK_REG_KA] = 181159,
    [GMB_TRK_REG_KP_WIDE] = 362319,   [GMB_TRK_REG_KI_WIDE] = 362319,
    [GMB_TRK_REG_KP_NARROW] = 181159, [GMB_TRK_REG_KI_NARROW] = 90580,
    [GMB_TRK_REG_LOCK] = 0x0408,      [GMB_TRK_REG_LOCK_THRESH] = 1u << 16,
    [GMB_TRK_REG_LOSS_THRESH] = 1u << 19, [GMB_TRK_REG_CAPTURE] = 5};

static const uint32_t trk_field[GMB_TRK_REG_CAPTURE + 1] = {
    0x11FFF,  0x11FFF,  0xFFFF,    0x1FF,     0xFFFFFF, 0xFFFFFF, 0xFFFFFF,
    0xFFFFFF, 0xFFFFFF, 0xFFFF,    0x7FFFFFF, 0x7FFFFFF, 0xFFFF,  0x7};

static int trk_pilot_index(const trk_line_t *line, int p) { return line->reg[p] & 0x1FFF; }

static int trk_pilot_enabled(const trk_line_t *line, int p) { return (line->reg[p] >> 16) & 1; }

static int trk_acq_len(const trk_line_t *line) { return line->reg[GMB_TRK_REG_GEAR] & 0xFF; }

static int trk_wide_len(const trk_line_t *line) { return (line->reg[GMB_TRK_REG_GEAR] >> 8) & 0xFF; }

static void trk_job(trk_line_t *line) {
  line->job_log2n = line->frame_log2n;
  for (int p = 0; p < GMB_TRK_PILOTS; p++) {
    trk_pilot_t *pilot = &line->pilot[p];
    int k = trk_pilot_index(line, p);
    int half = 1 << (line->frame_log2n - 1);
    long long cos36 = 0;
    long long sin36 = 0;

    pilot->valid = trk_pilot_enabled(line, p) && k >= 1 && k <= half - 1;
    if (pilot->valid) gmb_trk_coef(line->frame_log2n, k, &cos36, &sin36);
    pilot->cos36 = cos36;
    pilot->sin36 = sin36;
    pilot->recip = pilot->valid ? gmb_trk_recip(k) : 0;
  }
}

/* Loop control */
static int trk_after_capture(const trk_line_t *line) {
  return trk_wide_len(line) > 0 ? GEAR_WIDE : GEAR_NARROW;
}

static void trk_forget(trk_line_t *line) {
  line->locked = 0;
  line->pending = 0;
  line->stuff_held = 0;
  line->sym_open = 0;
  line->timing_known = 0;
}

static void trk_restart(trk_line_t *line) {
  trk_forget(line);
  line->gear = GEAR_WAIT;
}

static void trk_start(trk_line_t *line) {
  trk_restart(line);
  line->arm = ARM_PERIODS;
  line->freq = (int64_t)trk_sext(line->reg[GMB_TRK_REG_VCXO_START], 16) * 65536;
  line->symbols = 0;
}

static void trk_stop(trk_line_t *line) {
  trk_forget(line);
  line->gear = GEAR_IDLE;
}

void gmb_trk_init(int num_lines) {
  memset(trk_lines, 0, sizeof trk_lines);
  trk_num_lines = num_lines < 1 ? 1 : num_lines > GMB_TRK_LINES_MAX ? GMB_TRK_LINES_MAX : num_lines;
  for (int l = 0; l < GMB_TRK_LINES_MAX; l++) {
    memcpy(trk_lines[l].reg, trk_reset, sizeof trk_reset);
    trk_lines[l].frame_log2n = 14;
    trk_lines[l].job_log2n = 14;
    trk_lines[l].gear = GEAR_IDLE;
  }
  trk_error_count = 0;
  trk_peak = 0;
}

static trk_line_t *trk_line(int line) {
  if (line < 0 || line >= trk_num_lines) {
    printf("gmb_trk_model: ERROR line %d out of range\n", line);
    trk_error_count++;
    return &trk_lines[0];
  }
  return &trk_lines[line];
}

void gmb_trk_config(int index, int enable, int track) {
  trk_line_t *line = trk_line(index);
  int running = line->enable && line->track;

  line->enable = enable != 0;
  line->track = track != 0;
  if (!running && line->enable && line->track) trk_start(line);
  if (running && !(line->enable && line->track)) trk_stop(line);
}

void gmb_trk_frame(int index, int log2n) {
  trk_line_t *line = trk_line(index);

  if (log2n == line->frame_log2n) return;
  line->frame_log2n = log2n;
  trk_job(line);
}

int gmb_trk_write(int index, int word, int value) {
  trk_line_t *line = trk_line(index);
  uint32_t data = (uint32_t)value;

  if (word < 0 || word > GMB_TRK_REG_CAPTURE) return 1;
  data &= trk_field[word];
  if (word == GMB_TRK_REG_MIX && data > MIX_ONE) return 1;
  if (word == GMB_TRK_REG_LOCK && ((data & 0xFF) == 0 || (data >> 8) == 0)) return 1;
  if (word == GMB_TRK_REG_CAPTURE && data > CAPTURE_LOG2_MAX) return 1;
  line->reg[word] = data;
  if (word == GMB_TRK_REG_PILOT0 || word == GMB_TRK_REG_PILOT1) {
    trk_job(line);
    if (line->gear != GEAR_IDLE) {
      trk_restart(line);
      line->arm = ARM_PERIODS;
    }
  }
  return 0;
}

static int trk_status(const trk_line_t *line) {
  return line->gear | line->locked << 3 | (line->pending > 0) << 4 | (line->pending < 0) << 5 |
         line->pilot[0].valid << 6 | line->pilot[1].valid << 7;
}

int gmb_trk_slope(int index) {
  trk_line_t *line = trk_line(index);
  int64_t move = 0;

  if (line->gear == GEAR_IDLE || line->gear == GEAR_WAIT) return 0;
  if (line->start_known && line->timing_known && trk_seq_later(line->start_seq, line->timing_seq))
    move = line->start_move;
  return (int)trk_sat(trk_rs((line->timing + move * ONE_SAMPLE) * 4096, line->loop_log2n), 32);
}

static uint32_t trk_word_of(int64_t value, int high) {
  return high ? (uint32_t)(value >> 32) : (uint32_t)value;
}

int gmb_trk_read(int index, int word, int *err) {
  trk_line_t *line = trk_line(index);
  int p;

  *err = 0;
  if (word >= 0 && word <= GMB_TRK_REG_CAPTURE) return (int)line->reg[word];
  if (word >= GMB_TRK_REG_PHASE0 && word < GMB_TRK_REG_PHASE0 + GMB_TRK_PILOTS)
    return (int)line->pilot[word - GMB_TRK_REG_PHASE0].phase;
  if (word >= GMB_TRK_REG_ERROR0 && word < GMB_TRK_REG_ERROR0 + GMB_TRK_PILOTS)
    return line->pilot[word - GMB_TRK_REG_ERROR0].error;
  if (word >= GMB_TRK_REG_COS0 && word < GMB_TRK_REG_RECIP0) {
    p = (word - GMB_TRK_REG_COS0) / 4;
    if ((word - GMB_TRK_REG_COS0) % 4 < 2)
      return (int)trk_word_of(line->pilot[p].cos36, word & 1);
    return (int)trk_word_of(line->pilot[p].sin36, word & 1);
  }
  if (word >= GMB_TRK_REG_RECIP0 && word < GMB_TRK_REG_BIN0_RE)
    return (int)trk_word_of(line->pilot[(word - GMB_TRK_REG_RECIP0) / 2].recip, word & 1);
  if (word >= GMB_TRK_REG_BIN0_RE && word < GMB_TRK_REG_BIN0_RE + 8) {
    p = (word - GMB_TRK_REG_BIN0_RE) / 4;
    if ((word - GMB_TRK_REG_BIN0_RE) % 4 < 2)
      return (int)trk_word_of(line->pilot[p].bin_re, word & 1);
    return (int)trk_word_of(line->pilot[p].bin_im, word & 1);
  }
  switch (word) {
    case GMB_TRK_REG_STATUS:
      return trk_status(line);
    case GMB_TRK_REG_TIMING:
      return (int)line->timing;
    case GMB_TRK_REG_FREQ:
      return (int)line->freq;
    case GMB_TRK_REG_WORD:
      return line->word & 0xFFFF;
    case GMB_TRK_REG_SLOPE:
      return gmb_trk_slope(index);
    case GMB_TRK_REG_SYMBOLS:
      return line->symbols;
    default:
      *err = 1;
      return 0;
  }
}

int gmb_trk_word(int index) { return trk_line(index)->word; }
int gmb_trk_timing(int index) { return (int)trk_line(index)->timing; }
int gmb_trk_symbols(int index) { return trk_line(index)->symbols; }
int gmb_trk_gear(int index) { return trk_line(index)->gear; }
int gmb_trk_open(int index) { return trk_line(index)->sym_open; }
int gmb_trk_errors(void) { return trk_error_count; }

/* Per-symbol update */
static int64_t trk_capture_wrap(int64_t sum) {
  int shift = 64 - CAPTURE_SUM_BITS;
  return (int64_t)((uint64_t)sum << shift) >> shift;
}

static int trk_lock(trk_line_t *line) {
  int64_t magnitude = line->timing < 0 ? -line->timing : line->timing;
  int lock_len = line->reg[GMB_TRK_REG_LOCK] & 0xFF;
  int loss_len = (line->reg[GMB_TRK_REG_LOCK] >> 8) & 0xFF;

  if (!line->locked) {
    line->lock_count = magnitude <= line->reg[GMB_TRK_REG_LOCK_THRESH] ? line->lock_count + 1 : 0;
    if (line->lock_count < lock_len) return 0;
    line->locked = 1;
    line->lock_count = 0;
    return GMB_TRK_OUT_LOCK;
  }
  line->loss_count = magnitude > line->reg[GMB_TRK_REG_LOSS_THRESH] ? line->loss_count + 1 : 0;
  if (line->loss_count < loss_len) return 0;
  line->locked = 0;
  line->loss_count = 0;
  line->gear_count = 0;
  if ((line->start_part & 1) && trk_acq_len(line) > 0)
    line->gear = GEAR_ACQUISITION;
  else if (trk_wide_len(line) > 0)
    line->gear = GEAR_WIDE;
  return GMB_TRK_OUT_LOCK_LOST;
}

static int trk_update(trk_line_t *line) {
  int gear = line->gear;
  int start = gear == GEAR_WAIT;
  int capture = gear == GEAR_CAPTURE;
  int part = line->sym_part;
  int log2n = line->sym_log2n;
  int pending = line->pending;
  int capture_first = capture && (line->gear_count == 0 || line->sym_reref);
  int mix = (int)line->reg[GMB_TRK_REG_MIX];
  int out = GMB_TRK_OUT_UPDATE;
  int32_t residual[GMB_TRK_PILOTS] = {0, 0};
  int64_t predicted;
  int64_t error;
  int64_t control;

  /* Phases */
  for (int p = 0; p < GMB_TRK_PILOTS; p++) {
    trk_pilot_t *pilot = &line->pilot[p];
    if (part >> p & 1) {
      trk_bin(pilot->s1, pilot->s2, pilot->cos36, pilot->sin36, &pilot->bin_re, &pilot->bin_im);
      pilot->phase = (uint32_t)gmb_trk_phase(pilot->bin_re, pilot->bin_im);
    } else {
      pilot->bin_re = 0;
      pilot->bin_im = 0;
      pilot->phase = 0;
      pilot->error = 0;
    }
  }

  predicted = start ? 0 : trk_sat(line->timing + line->sym_move * ONE_SAMPLE, 32);

  /* Reference and errors */
  if (capture && line->sym_reref) {
    line->gear_count = 0;
    for (int p = 0; p < GMB_TRK_PILOTS; p++) line->pilot[p].capture_sum = 0;
  }
  for (int p = 0; p < GMB_TRK_PILOTS; p++) {
    trk_pilot_t *pilot = &line->pilot[p];
    int k = trk_pilot_index(line, p);
    if (!(part >> p & 1)) continue;
    if (start || capture_first || line->sym_reref)
      pilot->ref = pilot->phase - trk_delay_phase(predicted, k, log2n);
    residual[p] = trk_wrap32((int64_t)pilot->phase - pilot->ref - trk_delay_phase(predicted, k, log2n));
    pilot->error = (int32_t)trk_clamp(
        (int64_t)trk_rs_wide((wide_t)residual[p] * pilot->recip, 52 - log2n), TIMING_LIMIT);
  }

  /* Combined error and timing */
  if (gear == GEAR_WIDE || gear == GEAR_NARROW) {
    if (part == 3)
      error = trk_rs((int64_t)mix * line->pilot[0].error +
                         (int64_t)(MIX_ONE - mix) * line->pilot[1].error,
                     8);
    else
      error = line->pilot[part == 1 ? 0 : 1].error;
  } else {
    error = line->pilot[(part & 1) ? 0 : 1].error;
  }
  line->timing = trk_clamp(capture ? predicted : predicted + error, TIMING_LIMIT);
  line->timing_known = 1;
  line->timing_seq = line->sym_seq;

  /* Integrator and word */
  control = trk_clamp(line->timing + (pending > 0 ? ONE_SAMPLE : pending < 0 ? -ONE_SAMPLE : 0),
                      HALF_SAMPLE);
  if (gear == GEAR_ACQUISITION) {
    line->freq = trk_sat(line->freq + trk_rs(error * line->reg[GMB_TRK_REG_KA], 11), 32);
    line->word = (int)trk_sat(trk_rs(line->freq, 16), 16);
  } else if (gear == GEAR_WIDE || gear == GEAR_NARROW) {
    int narrow = gear == GEAR_NARROW;
    int64_t gain_i = line->reg[narrow ? GMB_TRK_REG_KI_NARROW : GMB_TRK_REG_KI_WIDE];
    int64_t gain_p = line->reg[narrow ? GMB_TRK_REG_KP_NARROW : GMB_TRK_REG_KP_WIDE];
    line->freq = trk_sat(line->freq + trk_rs(control * gain_i, 16), 32);
    line->word = (int)trk_sat(trk_rs(line->freq, 16) + trk_rs(control * gain_p, 28), 16);
  } else {
    line->word = (int)trk_sat(trk_rs(line->freq, 16), 16);
  }

  if (line->symbols < 0xFFFF) line->symbols++;

  /* Gear count */
  switch (gear) {
    case GEAR_WAIT:
      line->timing = 0;
      line->gear_count = 0;
      line->lock_count = 0;
      line->loss_count = 0;
      line->averaged = 0;
      for (int p = 0; p < GMB_TRK_PILOTS; p++) line->pilot[p].capture_sum = 0;
      line->loop_gen = line->sym_gen;
      line->loop_log2n = log2n;
      line->start_part = part;
      line->gear = ((part & 1) && trk_acq_len(line) > 0) ? GEAR_ACQUISITION : GEAR_CAPTURE;
      break;
    case GEAR_ACQUISITION:
      if (++line->gear_count < trk_acq_len(line)) break;
      line->gear_count = 0;
      if (line->averaged) {
        line->gear = trk_after_capture(line);
      } else {
        line->gear = GEAR_CAPTURE;
        line->timing = 0;
      }
      break;
    case GEAR_CAPTURE: {
      int capture_log2 = (int)line->reg[GMB_TRK_REG_CAPTURE];
      for (int p = 0; p < GMB_TRK_PILOTS; p++)
        if (part >> p & 1)
          line->pilot[p].capture_sum = trk_capture_wrap(line->pilot[p].capture_sum + residual[p]);
      if (++line->gear_count < 1 << capture_log2) break;
      for (int p = 0; p < GMB_TRK_PILOTS; p++) {
        trk_pilot_t *pilot = &line->pilot[p];
        if (part >> p & 1) pilot->ref += (uint32_t)(uint64_t)trk_rs(pilot->capture_sum, capture_log2);
        pilot->capture_sum = 0;
      }
      line->gear_count = 0;
      line->averaged = 1;
      line->gear = trk_after_capture(line);
      break;
    }
    case GEAR_WIDE:
      if (++line->gear_count < trk_wide_len(line)) break;
      line->gear_count = 0;
      line->gear = GEAR_NARROW;
      break;
    default:
      break;
  }

  if (line->gear == GEAR_NARROW) out |= trk_lock(line);

  /* Slip or stuff. A refused stuff holds off further stuffs until T is back
     inside the margin, so that the VCXO alone brings T back. */
  if (!start && line->gear != GEAR_CAPTURE && pending == 0 &&
      !(line->gear == GEAR_ACQUISITION && !line->averaged &&
        line->gear_count == trk_acq_len(line) - 1)) {
    if (line->timing <= REQUEST_MARGIN) line->stuff_held = 0;
    if (line->timing > REQUEST_MARGIN && !line->stuff_held) {
      line->pending = -1;
      out |= GMB_TRK_OUT_STUFF;
    } else if (line->timing < -REQUEST_MARGIN) {
      line->pending = 1;
      out |= GMB_TRK_OUT_SLIP;
    }
    if (out & (GMB_TRK_OUT_SLIP | GMB_TRK_OUT_STUFF))
      line->request_seq = (line->sym_seq + REQUEST_APPLY_DISTANCE) & SEQ_MASK;
  }

  line->done_gear = gear;
  line->done_capture_first = capture_first;
  return out;
}

int gmb_trk_sample(int index, int log2n, int pos, int flags, int seq, int gen, int epoch,
                   int value) {
  trk_line_t *line = trk_line(index);
  int move = (flags & GMB_TRK_TAG_EV_SLIP) ? 1
             : ((flags & GMB_TRK_TAG_EV_STUFF) && !(flags & GMB_TRK_TAG_EV_STUFF_REFUSED)) ? -1
                                                                                          : 0;
  int period_start = (flags & GMB_TRK_TAG_PERIOD_START) != 0;
  int out = 0;

  (void)pos;
  (void)epoch;

  /* Restarts */
  if (line->gear > GEAR_WAIT && (gen != line->loop_gen || log2n != line->loop_log2n))
    trk_restart(line);
  if (line->gear != GEAR_IDLE && period_start && (flags & GMB_TRK_TAG_EV_FRAME)) trk_restart(line);

  /* Period start. A start from idle or a pilot write waits out two of them. */
  if (period_start) {
    if (line->gear != GEAR_IDLE && line->arm > 0) line->arm--;
    line->start_known = 1;
    line->start_seq = seq & SEQ_MASK;
    line->start_move = move;
    if (line->start_seq == line->request_seq &&
        (flags & (GMB_TRK_TAG_EV_SLIP | GMB_TRK_TAG_EV_STUFF | GMB_TRK_TAG_EV_STUFF_REFUSED))) {
      if (line->pending < 0 && (flags & GMB_TRK_TAG_EV_STUFF_REFUSED)) line->stuff_held = 1;
      line->pending = 0;
    }
    /* Control dropped the request */
    if (line->start_seq == ((line->request_seq + 1) & SEQ_MASK)) line->pending = 0;
  }
  if (!(flags & GMB_TRK_TAG_KEEP)) return 0;

  /* First kept sample opens a symbol */
  if (flags & GMB_TRK_TAG_FIRST_KEPT) {
    line->sym_open = line->gear != GEAR_IDLE && line->arm == 0;
    line->sym_broken = 0;
    line->sym_part = 0;
    line->sym_gen = gen;
    line->sym_log2n = log2n;
    line->sym_move = move;
    line->sym_reref = (flags & (GMB_TRK_TAG_EV_BANK | GMB_TRK_TAG_EV_OFFSET)) != 0;
    line->sym_seq = seq & SEQ_MASK;
    for (int p = 0; p < GMB_TRK_PILOTS; p++) {
      int joins = line->pilot[p].valid && line->job_log2n == log2n &&
                  (line->gear == GEAR_WAIT || (line->start_part >> p & 1));
      line->pilot[p].s1 = 0;
      line->pilot[p].s2 = 0;
      if (joins) line->sym_part |= 1 << p;
    }
  }
  if (!line->sym_open) {
    if (flags & GMB_TRK_TAG_LAST_KEPT) {
      line->done_measured = 0;
      line->done_out = 0;
    }
    return 0;
  }

  if (gen != line->sym_gen || log2n != line->sym_log2n || (flags & GMB_TRK_TAG_EV_FRAME))
    line->sym_broken = 1;
  for (int p = 0; p < GMB_TRK_PILOTS; p++) {
    trk_pilot_t *pilot = &line->pilot[p];
    if (line->sym_part >> p & 1) trk_step(&pilot->s1, &pilot->s2, pilot->cos36, value);
  }

  if (flags & GMB_TRK_TAG_LAST_KEPT) {
    line->sym_open = 0;
    line->done_measured = !line->sym_broken && line->sym_part != 0;
    line->done_move = line->sym_move;
    if (line->done_measured) out = trk_update(line);
    line->done_out = out;
  }
  return out;
}

/* Pilot line */
typedef struct {
  int log2n;
  int ce;
  double offset_ppm;
  double noise;
  double snr_db;
  int word;
  int k[GMB_TRK_PILOTS];
  double amplitude[GMB_TRK_PILOTS];
  double phase[GMB_TRK_PILOTS];
  int64_t time_whole;
  double time_fraction;
  double time;
  uint64_t draw_state;
  int spare_valid;
  double spare;
} trk_pilot_line_t;

static trk_pilot_line_t trk_pilot_lines[GMB_TRK_LINES_MAX];

static double trk_uniform(trk_pilot_line_t *source) {
  source->draw_state = source->draw_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return ((double)(source->draw_state >> 11) + 0.5) * 0x1.0p-53;
}

static double trk_gauss(trk_pilot_line_t *source) {
  double radius;
  double angle;

  if (source->spare_valid) {
    source->spare_valid = 0;
    return source->spare;
  }
  radius = sqrt(-2.0 * log(trk_uniform(source)));
  angle = 2.0 * M_PI * trk_uniform(source);
  source->spare = radius * sin(angle);
  source->spare_valid = 1;
  return radius * cos(angle);
}

static void trk_line_noise(trk_pilot_line_t *source) {
  double reference = 0.0;

  for (int p = 0; p < GMB_TRK_PILOTS; p++)
    if (source->amplitude[p] > reference) reference = source->amplitude[p];
  source->noise = source->snr_db > 200.0
                      ? 0.0
                      : reference * sqrt((double)(1 << source->log2n) / 4.0 *
                                         pow(10.0, -source->snr_db / 10.0));
}

void gmb_trk_line_config(int line, int log2n, int ce, double offset_ppm, double snr_db,
                         int seed) {
  trk_pilot_line_t *source = &trk_pilot_lines[line & 3];

  memset(source, 0, sizeof *source);
  source->log2n = log2n;
  source->ce = ce;
  source->offset_ppm = offset_ppm;
  source->snr_db = snr_db;
  source->draw_state = (uint64_t)seed * 0x9E3779B97F4A7C15ULL + 0x2545F4914F6CDD1DULL;
  source->time_fraction = 0.25 + 0.5 * trk_uniform(source);
  trk_line_noise(source);
}

void gmb_trk_line_pilot(int line, int pilot, int k, double amplitude, double phase) {
  trk_pilot_line_t *source = &trk_pilot_lines[line & 3];

  source->k[pilot & 1] = k;
  source->amplitude[pilot & 1] = amplitude;
  source->phase[pilot & 1] = phase;
  trk_line_noise(source);
}

void gmb_trk_line_word(int line, int word) { trk_pilot_lines[line & 3].word = word; }

/* The transmitter repeats the last CE samples of each symbol in front of
   it, so a pilot has the same phase at the start of every symbol. */
int gmb_trk_line_next(int line) {
  trk_pilot_line_t *source = &trk_pilot_lines[line & 3];
  int64_t size = (int64_t)1 << source->log2n;
  int64_t period = size + source->ce;
  int64_t whole = source->time_whole % period;
  double value = 0.0;
  double rate;

  for (int p = 0; p < GMB_TRK_PILOTS; p++) {
    int64_t turns = ((int64_t)source->k[p] * (whole - source->ce + period)) % size;
    double angle = 2.0 * M_PI *
                   ((double)turns + (double)source->k[p] * source->time_fraction) / (double)size;
    value += source->amplitude[p] * cos(angle + source->phase[p]);
  }
  if (source->noise > 0.0) value += source->noise * trk_gauss(source);

  source->time = (double)source->time_whole + source->time_fraction;
  rate = 1.0 + 1e-6 * (source->offset_ppm + 0.01 * source->word);
  source->time_fraction += 1.0 / rate;
  while (source->time_fraction >= 1.0) {
    source->time_fraction -= 1.0;
    source->time_whole++;
  }

  value = nearbyint(value);
  if (value > 8388607.0) value = 8388607.0;
  if (value < -8388608.0) value = -8388608.0;
  return (int)value;
}

double gmb_trk_line_time(int line) { return trk_pilot_lines[line & 3].time; }

/* Lock meter. The true delay of a symbol is the far-end time of the centre
   of its window less that of the ideal window nearest to it. The loop holds
   the mean over the capture symbols of the true delay less the moves since
   the first capture period start, and the error after lock is measured
   against that. */
typedef struct {
  double capture_sum;
  int capture_count;
  int moves_base;
  double held;
  int lock_symbols;
  int lost;
  int count;
  double error_sum;
  double error_square;
} trk_meter_t;

static trk_meter_t trk_meters[GMB_TRK_LINES_MAX];

void gmb_trk_meter_reset(int line) {
  trk_meter_t *meter = &trk_meters[line & 3];
  memset(meter, 0, sizeof *meter);
  meter->lock_symbols = -1;
}

static double trk_true_delay(int line, double first_time, double last_time) {
  const trk_pilot_line_t *source = &trk_pilot_lines[line & 3];
  double size = (double)(1 << source->log2n);
  double period = size + source->ce;
  double ideal = source->ce + (size - 1.0) / 2.0;
  double offset = (first_time + last_time) / 2.0 - ideal;
  return offset - period * floor(offset / period + 0.5);
}

void gmb_trk_meter_symbol(int index, double first_time, double last_time, int moves) {
  trk_meter_t *meter = &trk_meters[index & 3];
  const trk_line_t *line = trk_line(index);
  double delay = trk_true_delay(index, first_time, last_time);

  if (meter->lock_symbols >= 0) {
    double error = delay - meter->held;
    meter->error_sum += error;
    meter->error_square += error * error;
    meter->count++;
  }
  if (line->done_measured && line->done_gear == GEAR_CAPTURE) {
    if (line->done_capture_first) {
      meter->capture_sum = 0.0;
      meter->capture_count = 0;
      meter->moves_base = moves - line->done_move;
    }
    meter->capture_sum += delay - (moves - meter->moves_base);
    meter->capture_count++;
    meter->held = meter->capture_sum / meter->capture_count;
  }
  if ((line->done_out & GMB_TRK_OUT_LOCK) && meter->lock_symbols < 0)
    meter->lock_symbols = line->symbols;
  if ((line->done_out & GMB_TRK_OUT_LOCK_LOST) && meter->lock_symbols >= 0) meter->lost++;
}

void gmb_trk_meter_result(int line, int *lock_symbols, int *count, double *rms_error,
                          double *mean_error, int *lost) {
  const trk_meter_t *meter = &trk_meters[line & 3];

  *lock_symbols = meter->lock_symbols;
  *count = meter->count;
  *rms_error = meter->count > 0 ? sqrt(meter->error_square / meter->count) : 1.0;
  *mean_error = meter->count > 0 ? meter->error_sum / meter->count : 0.0;
  *lost = meter->lost;
}

/* Closed loop on the model alone */
#define LOCK_LATENCY 64
#define LOCK_TARGET 100
#define PHASE_TARGET 0.01

static int trk_gain(double scale, double gain, int log2n, int ce) {
  return (int)lround(scale * gain / (1e-8 * (double)((1 << log2n) + ce)));
}

void gmb_trk_gains(int line, int log2n, int ce) {
  gmb_trk_write(line, GMB_TRK_REG_KA, trk_gain(128.0, 1.0 / 4, log2n, ce));
  gmb_trk_write(line, GMB_TRK_REG_KP_WIDE, trk_gain(256.0, 1.0 / 4, log2n, ce));
  gmb_trk_write(line, GMB_TRK_REG_KI_WIDE, trk_gain(4096.0, 1.0 / 64, log2n, ce));
  gmb_trk_write(line, GMB_TRK_REG_KP_NARROW, trk_gain(256.0, 1.0 / 8, log2n, ce));
  gmb_trk_write(line, GMB_TRK_REG_KI_NARROW, trk_gain(4096.0, 1.0 / 256, log2n, ce));
}

int gmb_trk_lock_run(int log2n, int ce, double offset_ppm, double snr_db, int seed, int symbols,
                     int *lock_symbols, double *rms_error, double *mean_error) {
  int size = 1 << log2n;
  int64_t sample_index = 0;
  int64_t request_at = -1;
  int request = 0;
  int64_t word_at = -1;
  int word_next = 0;
  int pending_move = 0;
  int seq = 0;
  int discard = ce;
  int pos = 0;
  int period_flags = 0;
  int symbol = 0;
  int moves = 0;
  int count;
  int lost;
  double first_time = 0.0;

  gmb_trk_init(1);
  gmb_trk_meter_reset(0);
  gmb_trk_frame(0, log2n);
  gmb_trk_line_config(0, log2n, ce, offset_ppm, snr_db, seed);
  gmb_trk_line_pilot(0, 0, size / 8, 524288.0, 0.7);
  gmb_trk_line_pilot(0, 1, size / 4, 524288.0, -1.9);
  gmb_trk_write(0, GMB_TRK_REG_PILOT0, (size / 8) | 1 << 16);
  gmb_trk_write(0, GMB_TRK_REG_PILOT1, (size / 4) | 1 << 16);
  gmb_trk_gains(0, log2n, ce);
  gmb_trk_config(0, 1, 1);

  while (symbol < symbols) {
    int flags = 0;
    int value;
    int out;

    if (word_at >= 0 && sample_index >= word_at) {
      gmb_trk_line_word(0, word_next);
      word_at = -1;
    }

    /* Framer timing */
    if (pos == 0) {
      if (request_at >= 0 && sample_index >= request_at) {
        pending_move = request;
        request_at = -1;
      }
      period_flags = 0;
      discard = ce;
      if (pending_move > 0) {
        discard++;
        moves++;
        period_flags = GMB_TRK_TAG_EV_SLIP;
      } else if (pending_move < 0 && discard > 0) {
        discard--;
        moves--;
        period_flags = GMB_TRK_TAG_EV_STUFF;
      } else if (pending_move < 0) {
        period_flags = GMB_TRK_TAG_EV_STUFF | GMB_TRK_TAG_EV_STUFF_REFUSED;
      }
      pending_move = 0;
      flags |= GMB_TRK_TAG_PERIOD_START;
    }
    flags |= period_flags;
    if (pos >= discard) flags |= GMB_TRK_TAG_KEEP;
    if (pos == discard) flags |= GMB_TRK_TAG_FIRST_KEPT;
    if (pos == discard + size - 1) flags |= GMB_TRK_TAG_LAST_KEPT;

    value = gmb_trk_line_next(0);
    if (flags & GMB_TRK_TAG_FIRST_KEPT) first_time = gmb_trk_line_time(0);

    out = gmb_trk_sample(0, log2n, pos, flags, seq, 0, 0, value);
    if (flags & GMB_TRK_TAG_LAST_KEPT)
      gmb_trk_meter_symbol(0, first_time, gmb_trk_line_time(0), moves);

    /* The word and requests reach the VCXO and framer some samples later */
    if (out & GMB_TRK_OUT_UPDATE) {
      word_next = gmb_trk_word(0);
      word_at = sample_index + LOCK_LATENCY;
    }
    if (out & (GMB_TRK_OUT_SLIP | GMB_TRK_OUT_STUFF)) {
      request = (out & GMB_TRK_OUT_SLIP) ? 1 : -1;
      request_at = sample_index + LOCK_LATENCY;
    }

    sample_index++;
    pos++;
    if (pos == discard + size) {
      pos = 0;
      seq = (seq + 1) & SEQ_MASK;
      symbol++;
    }
  }

  gmb_trk_meter_result(0, lock_symbols, &count, rms_error, mean_error, &lost);
  if (lost) printf("gmb_trk_model: lock lost %d times after lock\n", lost);
  return !(*lock_symbols >= 0 && *lock_symbols <= LOCK_TARGET && count > 0 &&
           *rms_error < PHASE_TARGET && lost == 0 && trk_error_count == 0);
}
