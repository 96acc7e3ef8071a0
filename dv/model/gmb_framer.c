/* Framer timing, TEQ and the expected FFT-out stream */

#include <stdlib.h>
#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"
/* The tracker model names two sizes that the register header also defines */
#undef GMB_TRK_PILOTS
#undef GMB_TRK_WORDS
#include "gmb_trk_model.h"

/* Symbol on its way out of the FFT-out port */
static struct {
  int active;
  int line;
  int tuser;
  int beats;
  int errors;
  gmb_sym_t *sym;
} out;

static void free_sym(gmb_sym_t *sym) {
  if (!sym) return;
  free(sym->samples);
  free(sym->exact);
  free(sym);
}

static gmb_sym_t *new_sym(int line, int ref, int log2n) {
  gmb_sym_t *sym = GMB_ALLOC(gmb_sym_t, 1);
  int n = 1 << log2n;

  if (!sym) abort();
  sym->line = line;
  sym->ref = ref;
  sym->log2n = log2n;
  sym->samples = GMB_ALLOC(int, n);
  sym->exact = GMB_ALLOC(double, n);
  if (!sym->samples || !sym->exact) abort();
  return sym;
}

/* Per-line queue of committed symbols, in commit order */
static void queue_push(gmb_line_t *state, gmb_sym_t *sym) {
  sym->next = NULL;
  if (state->tail)
    state->tail->next = sym;
  else
    state->head = sym;
  state->tail = sym;
}

static void queue_unlink(gmb_line_t *state, gmb_sym_t *previous, gmb_sym_t *sym) {
  if (previous)
    previous->next = sym->next;
  else
    state->head = sym->next;
  if (state->tail == sym) state->tail = previous;
  sym->next = NULL;
}

static void count_drop(gmb_line_t *state, int stamp) {
  state->drop_count = gmb_sat_inc(state->drop_count);
  gmb_irq_event(&state->irq[GMB_IRQ_SYM_DROP], stamp);
}

static void abandon_open(gmb_line_t *state) {
  if (!state->open) return;
  count_drop(state, state->irq[GMB_IRQ_SYM_DROP].clears);
  state->abandoned++;
  free_sym(state->open);
  state->open = NULL;
}

/* Reset */
static void line_reset(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  gmb_sym_t *sym = state->head;

  while (sym) {
    gmb_sym_t *next = sym->next;
    free_sym(sym);
    sym = next;
  }
  free_sym(state->open);
  state->open = NULL;
  state->head = NULL;
  state->tail = NULL;

  state->in_period = 0;
  state->pos = 0;
  state->discard = 0;
  state->log2n = gmb_m.log2n_max;
  state->ce = 0;
  state->slip_pending = 0;
  state->stuff_pending = 0;
  state->offset_pending = 0;
  state->offset_value = 0;
  state->bank_pending = 0;
  state->bank_settle = 0;
  state->active_bank = 0;
  state->epoch = 0;
  state->gen = 0;
  state->seq = 0;
  state->next_seq = 0;
  state->ref_count = 0;
  state->ref_pending = 0;
  state->ref_pending_unsure = 0;
  state->ref_count_unsure = 0;
  memset(state->delay, 0, sizeof state->delay);
}

void gmb_framer_reset(void) {
  int line;
  for (line = 0; line < GMB_M_LINES_MAX; line++) line_reset(line);
  free_sym(out.sym);
  memset(&out, 0, sizeof out);
}

void gmb_framer_enable(int line, int enable) {
  gmb_line_t *state = &gmb_m.line[line];
  if (!enable) return;
  state->in_period = 0;
  abandon_open(state);
}

void gmb_framer_soft_reset(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  gmb_sym_t *sym;
  int ref_queued = 0;

  state->gen = (state->gen + 1) & GMB_GEN_MASK;
  state->in_period = 0;
  state->slip_pending = 0;
  state->stuff_pending = 0;
  state->offset_pending = 0;
  state->bank_pending = 0;
  memset(state->delay, 0, sizeof state->delay);
  abandon_open(state);

  /* One committed symbol may already have started inside the block without
     a transfer at the port yet, so every unsent one may still come out. */
  for (sym = state->head; sym; sym = sym->next) {
    sym->optional = 1;
    if (sym->ref) ref_queued = 1;
  }

  if (ref_queued) {
    state->ref_pending = 0;
    state->ref_pending_unsure = 1;
    state->ref_count_unsure = 1;
  } else if (!(out.active && out.line == line && out.sym && out.sym->ref)) {
    state->ref_pending = 0;
  }
}

int gmb_framer_open_symbol(int line) { return gmb_m.line[line].open != NULL; }

/* Reference symbol */
void gmb_framer_ref_send(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  gmb_sym_t *sym = new_sym(line, 1, state->log2n);
  int n = 1 << state->log2n;
  int waiting = 0;
  gmb_sym_t *queued;
  int index;

  for (queued = state->head; queued; queued = queued->next)
    if (!queued->optional) waiting++;
  for (index = 0; index < n; index++) {
    int word = index / 2;
    uint32_t value = state->ref[word] >> (16 * (index & 1));
    sym->samples[index] = state->ref_known[word] ? gmb_sext(value, 16) * 256 : GMB_UNKNOWN;
    sym->exact[index] = 0.0;
  }
  sym->gen = state->gen;
  sym->seq = state->ref_count;
  sym->epoch = state->epoch;
  sym->committed = 1;

  /* with four committed symbols waiting, the reference may commit later */
  sym->strict = waiting < 4;

  state->ref_count = (state->ref_count + 1) & GMB_SEQ_MASK;
  state->ref_pending = 1;
  queue_push(state, sym);
}

/* Timing stage: first sample of a period */
static void period_start(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  uint32_t frame_in_use = GMB_FIELD_PUT(state->log2n, GMB_FRAME_LOG2N) |
                          GMB_FIELD_PUT(state->ce, GMB_FRAME_CE);
  int epoch_step = 0;

  state->period_moved = 0;
  state->period_events = 0;
  if (state->frame != frame_in_use) {
    state->period_moved = 1;
    state->period_events |= GMB_TRK_TAG_EV_FRAME;
    state->log2n = (int)GMB_FIELD_GET(state->frame, GMB_FRAME_LOG2N);
    state->ce = (int)GMB_FIELD_GET(state->frame, GMB_FRAME_CE);
    gmb_track_frame(line, state->log2n);
    gmb_irq_event(&state->irq[GMB_IRQ_FRAME_APPLIED], state->irq[GMB_IRQ_FRAME_APPLIED].clears);
  }

  state->discard = state->ce;
  if (state->offset_pending) {
    state->discard += state->offset_value;
    state->offset_pending = 0;
    state->period_moved = 1;
    state->period_events |= GMB_TRK_TAG_EV_OFFSET;
    epoch_step = 1;
    gmb_irq_event(&state->irq[GMB_IRQ_OFFSET_APPLIED],
                  state->irq[GMB_IRQ_OFFSET_APPLIED].clears);
  }

  if (state->slip_pending) {
    state->discard++;
    state->slip_pending = 0;
    state->period_moved = 1;
    state->period_events |= GMB_TRK_TAG_EV_SLIP;
  } else if (state->stuff_pending) {
    state->stuff_pending = 0;
    state->period_events |= GMB_TRK_TAG_EV_STUFF;
    if (state->discard > 0) {
      state->discard--;
      state->period_moved = 1;
    } else {
      state->period_events |= GMB_TRK_TAG_EV_STUFF_REFUSED;
      state->stuff_refused_count = gmb_sat_inc(state->stuff_refused_count);
      gmb_irq_event(&state->irq[GMB_IRQ_STUFF_REFUSED],
                    state->irq[GMB_IRQ_STUFF_REFUSED].clears);
    }
  }

  if (state->bank_pending) {
    state->active_bank ^= 1;
    state->bank_pending = 0;
    state->bank_settle = GMB_BANK_SETTLE_BEATS;
    state->period_events |= GMB_TRK_TAG_EV_BANK;
    epoch_step = 1;
    gmb_irq_event(&state->irq[GMB_IRQ_BANK_SWITCHED], state->irq[GMB_IRQ_BANK_SWITCHED].clears);
  }

  state->epoch = (state->epoch + epoch_step) & GMB_EPOCH_MASK;
  state->seq = state->next_seq;
  state->next_seq = (state->next_seq + 1) & GMB_SEQ_MASK;
  state->pos = 0;
  state->in_period = 1;
}

/* One accepted sample of an enabled line */
static void take_sample(int line, int sample) {
  gmb_line_t *state = &gmb_m.line[line];
  int n;
  int kept_index;
  int teq;
  int flags;
  double exact;
  gmb_cor_sample_t tagged;

  tagged.period_start = !state->in_period || state->pos >= state->discard + (1 << state->log2n);
  if (tagged.period_start) {
    period_start(line);
    gmb_track_period_started(line, state->period_events);
  }
  n = 1 << state->log2n;

  tagged.value = sample;
  tagged.pos = state->pos;
  tagged.log2n = state->log2n;
  tagged.last_kept = state->pos - state->discard == n - 1;
  tagged.moved = state->period_moved;
  gmb_cor_sample(line, &tagged);
  gmb_train_sample(line, tagged.period_start);

  memmove(&state->delay[1], &state->delay[0], sizeof(int) * (GMB_M_TEQ_TAPS - 1));
  state->delay[0] = sample;
  teq = gmb_teq_out(state->teq_tap[state->active_bank], state->delay, (int)state->teq_shift,
                    &exact);

  kept_index = state->pos - state->discard;
  flags = state->period_events | (tagged.period_start ? GMB_TRK_TAG_PERIOD_START : 0) |
          (kept_index >= 0 ? GMB_TRK_TAG_KEEP : 0) |
          (kept_index == 0 ? GMB_TRK_TAG_FIRST_KEPT : 0) |
          (kept_index == n - 1 ? GMB_TRK_TAG_LAST_KEPT : 0);
  state->pos++;

  if (kept_index == 0) {
    abandon_open(state);
    state->open = new_sym(line, 0, state->log2n);
    state->open->gen = state->gen;
    state->open->seq = state->seq;
    state->open->epoch = state->epoch;
    state->open->drop_stamp = state->irq[GMB_IRQ_SYM_DROP].clears;
  }

  if (kept_index >= 0 && state->open) {
    state->open->samples[kept_index] = teq;
    state->open->exact[kept_index] = exact;
    state->open->kept = kept_index + 1;
  }

  /* The record takes the tracker's slope before this symbol updates it */
  if (kept_index == n - 1 && state->open) {
    gmb_sym_t *sym = state->open;
    int known;
    state->open = NULL;
    sym->committed = 1;
    sym->strict = 1;
    sym->slope = gmb_track_record_slope(line, state->slope, &known);
    sym->slope_known = known;
    queue_push(state, sym);
    gmb_feq_add_record(line, sym->gen, sym->seq, sym->slope, sym->slope_known);
  }

  gmb_track_sample(line, flags, state->pos - 1, state->log2n, state->seq, state->gen,
                   state->epoch, teq);
}

/* Samples the timing stage takes before its next period start */
int gmb_m_period_left(int line) {
  const gmb_line_t *state;

  if (!gmb_line_valid(line)) return -1;
  state = &gmb_m.line[line];
  if (!state->in_period) return 0;
  return state->discard + (1 << state->log2n) - state->pos;
}

void gmb_m_afe_beat(int line, int s0, int s1) {
  gmb_line_t *state;

  if (gmb_m.samples_per_beat == 2) line = 0;
  if (!gmb_line_valid(line)) return;
  state = &gmb_m.line[line];
  if (!(state->ctrl & GMB_CTRL_ENABLE_MASK)) return;
  if (state->bank_settle > 0) state->bank_settle--;

  take_sample(line, gmb_sext((uint32_t)s0, 16));
  if (gmb_m.samples_per_beat == 2) take_sample(line, gmb_sext((uint32_t)s1, 16));
}

/* Matching on the FFT-out stream */
static gmb_sym_t *match(int line, int ref, int gen, int seq) {
  gmb_line_t *state = &gmb_m.line[line];
  gmb_sym_t *previous = NULL;
  gmb_sym_t *sym;
  gmb_sym_t *found = NULL;

  for (sym = state->head; sym; sym = sym->next)
    if (sym->ref == ref && sym->gen == gen && sym->seq == seq) {
      found = sym;
      break;
    }

  /* After a cancelled reference send the count may or may not have moved, so
     the first reference seen afterwards sets it. */
  if (!found && ref && state->ref_count_unsure) {
    for (sym = state->head; sym; sym = sym->next)
      if (sym->ref && !sym->optional && sym->gen == gen) {
        int shift = seq - sym->seq;
        gmb_sym_t *later;
        for (later = sym; later; later = later->next)
          if (later->ref && !later->optional) later->seq = (later->seq + shift) & GMB_SEQ_MASK;
        state->ref_count = (state->ref_count + shift) & GMB_SEQ_MASK;
        found = sym;
        break;
      }
  }
  if (!found) return NULL;

  /* everything committed ahead of it was dropped, or is a late reference */
  sym = state->head;
  while (sym != found) {
    gmb_sym_t *next = sym->next;
    if (!sym->ref) {
      count_drop(state, sym->drop_stamp);
      if (sym->optional) state->flushed++;
    } else if (sym->optional) {
      state->flushed++;
    } else if (sym->strict || ref) {
      gmb_model_error("FFT out line %d: reference symbol %d overtaken by %s symbol %d", line,
                      sym->seq, ref ? "reference" : "data", seq);
    } else {
      previous = sym;
      sym = next;
      continue;
    }
    queue_unlink(state, previous, sym);
    free_sym(sym);
    sym = next;
  }
  queue_unlink(state, previous, found);
  return found;
}

static void begin_symbol(int line, int tuser) {
  int tag = (tuser >> 5) & GMB_TAG_MASK;
  int log2n = tuser & 0x1F;
  int ref = (tag & GMB_TAG_REF) != 0;
  int gen = (tag >> 16) & GMB_GEN_MASK;
  int seq = tag & GMB_SEQ_MASK;
  gmb_line_t *state = &gmb_m.line[line];

  out.active = 1;
  out.line = line;
  out.tuser = tuser;
  out.beats = 0;
  out.errors = 0;
  out.sym = match(line, ref, gen, seq);

  if (!out.sym) {
    gmb_model_error("FFT out line %d: unexpected %s symbol gen %d seq %d", line,
                    ref ? "reference" : "data", gen, seq);
    out.errors++;
  } else if (out.sym->log2n != log2n) {
    gmb_model_error("FFT out line %d seq %d: log2 N %d, expected %d", line, seq, log2n,
                    out.sym->log2n);
    out.errors++;
  }
  if (out.sym && ref) state->ref_count_unsure = 0;

  gmb_feq_push_desc(line, tag, log2n, out.sym ? out.sym->epoch : 0, out.sym);
}

static int compare_sample(int index, int seen) {
  int expected;
  seen = gmb_sext((uint32_t)seen, 24);
  if (!out.sym || index >= (1 << out.sym->log2n)) return 0;
  expected = out.sym->samples[index];
  if (expected == GMB_UNKNOWN) {
    gmb_model_skip(GMB_SKIP_REF_WINDOW);
    return 0;
  }
  if (seen == expected) return 0;
  if (out.errors < 4)
    gmb_model_error("FFT out line %d %s %d sample %d: 0x%06x, expected 0x%06x", out.line,
                    out.sym->ref ? "reference" : "seq", out.sym->seq, index, seen & 0xFFFFFF,
                    expected & 0xFFFFFF);
  else
    gmb_m.errors++;
  out.errors++;
  return 1;
}

int gmb_m_fft_out_beat(int line, int tuser, int d0, int d1, int last) {
  int mismatches = 0;
  int n;

  tuser &= 0x3FFFFFF;
  if (!gmb_line_valid(line)) {
    gmb_model_error("FFT out: line %d does not exist in this build", line);
    return 1;
  }
  if (!out.active) begin_symbol(line, tuser);
  n = 1 << (out.tuser & 0x1F);

  if (line != out.line || tuser != out.tuser) {
    gmb_model_error("FFT out: TID/TUSER changed inside a symbol (%d/0x%07x, was %d/0x%07x)", line,
                    tuser, out.line, out.tuser);
    mismatches++;
  }
  mismatches += compare_sample(2 * out.beats, d0);
  mismatches += compare_sample(2 * out.beats + 1, d1);
  out.beats++;

  if (out.beats == n / 2 && !last) {
    gmb_model_error("FFT out line %d: no TLAST on beat %d", line, out.beats - 1);
    mismatches++;
  }
  if (!last) return mismatches;

  if (out.beats != n / 2) {
    gmb_model_error("FFT out line %d: TLAST on beat %d of %d", line, out.beats - 1, n / 2);
    mismatches++;
  }
  gmb_m.checks++;

  if (out.sym) {
    gmb_line_t *state = &gmb_m.line[out.line];
    if (out.sym->ref) {
      gmb_sym_t *sym;
      int more = 0;
      gmb_irq_event(&state->irq[GMB_IRQ_REF_SENT], state->irq[GMB_IRQ_REF_SENT].clears);
      for (sym = state->head; sym; sym = sym->next)
        if (sym->ref && !sym->optional) more = 1;
      if (!more) {
        state->ref_pending = 0;
        state->ref_pending_unsure = 0;
      }
    } else {
      state->sent_count = gmb_sat_inc(state->sent_count);
    }
  } else if (!((out.tuser >> 5) & GMB_TAG_REF)) {
    gmb_line_t *state = &gmb_m.line[out.line];
    state->sent_count = gmb_sat_inc(state->sent_count);
  }

  out.active = 0;
  free_sym(out.sym);
  out.sym = NULL;
  return mismatches;
}

/* Quiescent point: whatever was committed and not sent was dropped */
void gmb_framer_resolve(void) {
  int line;

  if (out.active) return;
  for (line = 0; line < gmb_m.num_lines; line++) {
    gmb_line_t *state = &gmb_m.line[line];
    gmb_sym_t *sym = state->head;

    while (sym) {
      gmb_sym_t *next = sym->next;
      if (!sym->ref) {
        count_drop(state, sym->drop_stamp);
          if (sym->optional) state->flushed++;
      } else if (sym->optional) {
        state->flushed++;
      } else {
        gmb_model_error("line %d: reference symbol %d was never sent", line, sym->seq);
      }
      free_sym(sym);
      sym = next;
    }
    state->head = NULL;
    state->tail = NULL;
    if (state->ref_pending_unsure) {
      state->ref_pending = 0;
      state->ref_pending_unsure = 0;
    }
  }
}

int gmb_framer_final(const int *drop_count_per_line) {
  int line;
  int errors = 0;

  if (out.active) {
    gmb_model_error("FFT out: test ended inside a symbol of line %d", out.line);
    errors++;
  }
  for (line = 0; line < gmb_m.num_lines; line++) {
    gmb_line_t *state = &gmb_m.line[line];
    uint32_t seen = drop_count_per_line ? (uint32_t)drop_count_per_line[line] : 0;
    int open = state->open != NULL;

    gmb_m.checks++;
    if (!drop_count_per_line ||
        (seen != state->drop_count && !(open && seen == state->drop_count + 1))) {
      gmb_model_error("line %d: DROP_COUNT %u, expected %u%s", line, seen, state->drop_count,
                      open ? " or one more (open symbol)" : "");
      errors++;
    }
    printf("gmb_model: line %d: %u data symbols sent, %u dropped (%d abandoned, %d flushed by "
           "soft reset), %u stuffs refused\n",
           line, state->sent_count, state->drop_count, state->abandoned, state->flushed,
           state->stuff_refused_count);
  }
  return errors;
}
