/* Pilot tracker inside the block: tags in, requests, VCXO words, slopes and lock out */

#include <math.h>
#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"
/* The tracker model names two sizes that the register header also defines */
#undef GMB_TRK_PILOTS
#undef GMB_TRK_WORDS
#include "gmb_trk_model.h"

#define WORD_QUEUE 64
#define GEAR_CAPTURE 3

typedef struct {
  long long taken;
  int moves;
  double first_time;
  int request;
  int slope_unsure;
  int words[WORD_QUEUE];
  int word_head;
  int word_count;
  int port_word;
  int capture_run;
  int moves_base;
  double capture_sum;
  int capture_count;
  long dropped;
  long updates;
  long requests;
  long locks;
  long lock_losses;
} track_line_t;

static track_line_t track[GMB_M_LINES_MAX];

/* True delay and moves of every symbol the pilot source sent, for a lock figure anchored to the
   block's own lock symbol. The symbol boundaries and moves are the block model's, so the figure
   holds only while the block model follows the block, which the same run checks. */
#define METER_SYMBOLS 8192
typedef struct {
  double delay[METER_SYMBOLS];
  int moves[METER_SYMBOLS];
  int own[METER_SYMBOLS];
  int tracked[METER_SYMBOLS];
  int first_tracked;
  int frame_seen;
  int count;
} symbol_log_t;

static symbol_log_t symbol_log[GMB_M_LINES_MAX];

void gmb_track_reset(void) {
  memset(track, 0, sizeof track);
  memset(symbol_log, 0, sizeof symbol_log);
  gmb_trk_init(gmb_m.num_lines);
  for (int line = 0; line < gmb_m.num_lines; line++) gmb_trk_frame(line, gmb_m.log2n_max);
}

void gmb_track_soft_reset(int line) { track[line].request = 0; }

static int tracking(int line) {
  uint32_t ctrl = gmb_m.line[line].ctrl;
  return (ctrl & GMB_CTRL_ENABLE_MASK) && (ctrl & GMB_CTRL_TRACK_MASK);
}

/* A record committed around a change of TRACK may take either slope */
void gmb_track_ctrl(int line, uint32_t old_ctrl, uint32_t new_ctrl) {
  uint32_t both = GMB_CTRL_ENABLE_MASK | GMB_CTRL_TRACK_MASK;

  gmb_trk_config(line, (new_ctrl & GMB_CTRL_ENABLE_MASK) != 0,
                 (new_ctrl & GMB_CTRL_TRACK_MASK) != 0);
  /* Words the port never showed die when tracking stops or starts, because the
     port takes the VCXO register meanwhile and the next start strobes afresh. */
  if (((old_ctrl & both) == both) != ((new_ctrl & both) == both)) track[line].word_count = 0;
  if (((old_ctrl ^ new_ctrl) & GMB_CTRL_TRACK_MASK) && !gmb_m.quiescent)
    track[line].slope_unsure = 1;
}

void gmb_track_frame(int line, int log2n) { gmb_trk_frame(line, log2n); }

/* Slope of the record that a data symbol gets at its commit */
uint32_t gmb_track_record_slope(int line, uint32_t register_slope, int *known) {
  int unsure = track[line].slope_unsure;

  track[line].slope_unsure = 0;
  *known = !unsure;
  if (unsure) return 0;
  if (!(gmb_m.line[line].ctrl & GMB_CTRL_TRACK_MASK)) return register_slope;
  return (uint32_t)gmb_trk_slope(line);
}

/* A request leaves after the symbol's last kept sample, when the next
   period has begun, so it waits out one period start before it is pending. */
void gmb_track_period_started(int line, int events) {
  gmb_line_t *state = &gmb_m.line[line];

  if ((events & GMB_TRK_TAG_EV_SLIP)) track[line].moves++;
  if ((events & GMB_TRK_TAG_EV_STUFF) && !(events & GMB_TRK_TAG_EV_STUFF_REFUSED))
    track[line].moves--;
  if (track[line].request != 0) {
    /* The block issues the request some 300 cycles after this period start.
       A job that ended at an earlier period start has cleared BUSY by then,
       and one whose last pass ends here normally has too (always in the CPE),
       so only a job that keeps running holds the request. */
    int hold = gmb_cor_busy(line) > 0 && !gmb_cor_last_pass_ends(line);
    int drop = state->slip_pending || state->stuff_pending || hold || !tracking(line);
    if (!drop && track[line].request > 0) state->slip_pending = 1;
    if (!drop && track[line].request < 0) state->stuff_pending = 1;
    if (drop) track[line].dropped++;
  }
  track[line].request = 0;
}

static void word_push(track_line_t *line, int word) {
  if (line->word_count == WORD_QUEUE) {
    line->word_head = (line->word_head + 1) % WORD_QUEUE;
    line->word_count--;
  }
  line->words[(line->word_head + line->word_count) % WORD_QUEUE] = word;
  line->word_count++;
}

void gmb_track_sample(int line, int flags, int pos, int log2n, int seq, int gen, int epoch,
                      int value) {
  track_line_t *mine = &track[line];
  gmb_line_t *state = &gmb_m.line[line];
  long long index = mine->taken++;
  int gear;
  int out;

  /* A symbol whose tags show a frame change is never measured, so it gets no number */
  if (flags & GMB_TRK_TAG_EV_FRAME) symbol_log[line].frame_seen = 1;
  if ((flags & GMB_TRK_TAG_FIRST_KEPT) && gmb_trs_active(line))
    mine->first_time = gmb_trs_time(line, index);

  gear = gmb_trk_gear(line);
  out = gmb_trk_sample(line, log2n, pos, flags, seq, gen, epoch, value);

  /* Symbols opened before the loop took effect are not counted */
  if ((flags & GMB_TRK_TAG_FIRST_KEPT) && gmb_trs_active(line))
    symbol_log[line].first_tracked = tracking(line) && gmb_trk_open(line);

  /* Held delay: the mean over the capture symbols of the true delay less the moves since the first */
  if ((flags & GMB_TRK_TAG_LAST_KEPT) && gmb_trs_active(line)) {
    double last_time = gmb_trs_time(line, index);
    symbol_log_t *log = &symbol_log[line];
    gmb_trk_meter_symbol(line, mine->first_time, last_time, mine->moves);
    if (log->frame_seen) {
      log->frame_seen = 0;
    } else if (log->count < METER_SYMBOLS) {
      double size = (double)(1 << log2n);
      double period = size + gmb_m.line[line].ce;
      double offset = (mine->first_time + last_time) / 2.0 - (gmb_m.line[line].ce + (size - 1.0) / 2.0);
      log->delay[log->count] = offset - period * floor(offset / period + 0.5);
      log->moves[log->count] = mine->moves;
      log->tracked[log->count] = log->first_tracked;
      log->own[log->count] = (flags & GMB_TRK_TAG_EV_SLIP) ? 1
                             : ((flags & GMB_TRK_TAG_EV_STUFF) && !(flags & GMB_TRK_TAG_EV_STUFF_REFUSED))
                                 ? -1
                                 : 0;
      log->count++;
    }
    if ((out & GMB_TRK_OUT_UPDATE) && gear == GEAR_CAPTURE) {
      double size = (double)(1 << log2n);
      double period = size + gmb_m.line[line].ce;
      double delay = (mine->first_time + last_time) / 2.0 - (gmb_m.line[line].ce + (size - 1.0) / 2.0);
      int own = (flags & GMB_TRK_TAG_EV_SLIP) ? 1
                : ((flags & GMB_TRK_TAG_EV_STUFF) && !(flags & GMB_TRK_TAG_EV_STUFF_REFUSED)) ? -1
                                                                                              : 0;
      delay -= period * floor(delay / period + 0.5);
      if (!mine->capture_run) {
        mine->capture_run = 1;
        mine->capture_sum = 0.0;
        mine->capture_count = 0;
        mine->moves_base = mine->moves - own;
      }
      mine->capture_sum += delay - (mine->moves - mine->moves_base);
      mine->capture_count++;
    } else if (out & GMB_TRK_OUT_UPDATE) {
      mine->capture_run = 0;
    }
  }

  if (out & GMB_TRK_OUT_UPDATE) {
    mine->updates++;
    if (tracking(line)) word_push(mine, gmb_trk_word(line) & 0xFFFF);
  }
  if (out & (GMB_TRK_OUT_SLIP | GMB_TRK_OUT_STUFF)) {
    mine->requests++;
    mine->request = (out & GMB_TRK_OUT_SLIP) ? 1 : -1;
  }
  if (out & GMB_TRK_OUT_LOCK)
    gmb_irq_event(&state->irq[GMB_IRQ_TRK_LOCK], state->irq[GMB_IRQ_TRK_LOCK].clears);
  if (out & GMB_TRK_OUT_LOCK_LOST)
    gmb_irq_event(&state->irq[GMB_IRQ_TRK_LOCK_LOST], state->irq[GMB_IRQ_TRK_LOCK_LOST].clears);
  if (out & GMB_TRK_OUT_LOCK) mine->locks++;
  if (out & GMB_TRK_OUT_LOCK_LOST) mine->lock_losses++;
}

/* VCXO strobe at the port. While the line tracks, the word must be the
   next one the tracker model made, or one it made later if the block
   strobes only on a change. Words the strobe passes over must equal the word
   already on the port. */
int gmb_m_vcxo(int line, int word) {
  track_line_t *mine;
  int previous;

  if (!gmb_line_valid(line)) return 0;
  mine = &track[line];
  previous = mine->port_word;
  word &= 0xFFFF;
  mine->port_word = word;
  if (!tracking(line)) return 0;

  gmb_m.checks++;
  if (mine->word_count == 0) {
    if (word == (gmb_trk_word(line) & 0xFFFF)) return 0;
    gmb_model_error("line %d: VCXO word 0x%04x with no tracker update pending (tracker 0x%04x)",
                    line, word, gmb_trk_word(line) & 0xFFFF);
    return 1;
  }
  while (mine->word_count > 0) {
    int expected = mine->words[mine->word_head];
    mine->word_head = (mine->word_head + 1) % WORD_QUEUE;
    mine->word_count--;
    if (expected == word) return 0;
    if (expected != previous) {
      gmb_model_error("line %d: VCXO word 0x%04x, expected 0x%04x", line, word, expected);
      mine->word_count = 0;
      return 1;
    }
  }
  gmb_model_error("line %d: VCXO word 0x%04x is none the tracker made", line, word);
  return 1;
}

/* Tracker window, word r at line offset GMB_TRK + 4 r */
void gmb_track_access(int line, int word, int write, uint32_t wdata, int *error, uint32_t *data,
                      uint32_t *known) {
  int err = 0;

  *error = 0;
  *data = 0;
  *known = 0xFFFFFFFFu;
  if (write) {
    *error = gmb_trk_write(line, word, (int)wdata) != 0;
    return;
  }
  /* The Goertzel queue drops beats on cycle timing that the model never sees, so the
     testbench judges DROPS on its own */
  if (word == (int)((GMB_TRK_DROPS - GMB_TRK) / 4u)) {
    *known = 0;
    return;
  }
  *data = (uint32_t)gmb_trk_read(line, word, &err);
  if (err) {
    *error = 1;
    *data = 0;
    return;
  }
  if (word >= GMB_TRK_REG_STATUS && !gmb_m.quiescent) {
    *known = 0;
    gmb_model_skip(GMB_SKIP_TIMED_READ);
  }
}

/* Figures of the tracked lines, for the testbench */
void gmb_track_result(int line, int *lock_symbols, int *after_lock, double *rms_error,
                      double *mean_error, int *lost) {
  gmb_trk_meter_result(line, lock_symbols, after_lock, rms_error, mean_error, lost);
}

void gmb_track_counts(int line, int *updates, int *requests, int *locks, int *lock_losses) {
  const track_line_t *mine = &track[line & 3];
  *updates = (int)mine->updates;
  *requests = (int)mine->requests;
  *locks = (int)mine->locks;
  *lock_losses = (int)mine->lock_losses;
}

double gmb_track_held_delay(int line) {
  const track_line_t *mine = &track[line & 3];
  return mine->capture_count > 0 ? mine->capture_sum / mine->capture_count : NAN;
}

int gmb_track_errors(void) { return gmb_trk_errors(); }

/* Lock figure of the block. Symbol k (from 1) is the k-th symbol whose first kept sample came
   after the loop last started, which is the block's SYMBOLS = k when every symbol is measured.
   The held delay averages the capture symbols less the moves since the first of them, and the
   error of every later symbol after the lock symbol is its true delay less the held delay. */
void gmb_track_rtl_meter(int line, int lock_symbol, int capture_first, int capture_count,
                         int *after, double *rms_error, double *mean_error) {
  const symbol_log_t *log = &symbol_log[line & 3];
  double held = 0.0;
  double sum = 0.0;
  double square = 0.0;
  int start = log->count;
  int base;

  *after = 0;
  *rms_error = 1.0;
  *mean_error = 0.0;
  while (start > 0 && log->tracked[start - 1]) start--;
  if (capture_first < 1 || capture_count < 1 ||
      start + capture_first + capture_count - 1 > log->count || lock_symbol < capture_first)
    return;
  base = log->moves[start + capture_first - 1] - log->own[start + capture_first - 1];
  for (int k = capture_first; k < capture_first + capture_count; k++)
    held += log->delay[start + k - 1] - (log->moves[start + k - 1] - base);
  held /= capture_count;
  for (int k = lock_symbol + 1; start + k <= log->count; k++) {
    double error = log->delay[start + k - 1] - held;
    sum += error;
    square += error * error;
    (*after)++;
  }
  if (*after > 0) {
    *rms_error = sqrt(square / *after);
    *mean_error = sum / *after;
  }
}

