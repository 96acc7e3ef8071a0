/* Solver jobs, their result registers and the TEQ training sequencer */

#include <string.h>

#include "gmb_slv_model.h"

/* the register header gives the same limit as an unsigned constant */
#undef GMB_SLV_ITERATIONS_MAX

#include "gmb_cor_model.h"
#include "gmb_model_int.h"
#include "gmb_train.h"

/* The tracker model's tag flag for an applied frame change */
#define FRAME_EVENT (1 << 9)
#define RESTARTS_MAX 255
#define TSEQ_IRQ_BITS 16

/* Samples of a line within which a period start may come before or after the
   block's own FRAME write of the DATA step, which lags the model's by the
   FEQ's 36 cycles and the input FIFO */
#define DATA_FRAME_GUARD 8

/* Periods of the line that REFERENCE waits for TRAIN_DONE */
#define REFERENCE_PERIODS_MAX 16

enum { JOB_NONE, JOB_FLIGHT };

typedef struct {
  /* job registers */
  uint32_t cfg0;
  uint32_t cfg1;
  uint32_t exp0;
  uint32_t exp1;
  uint32_t tseq_cfg;

  /* job in flight: the block ends it at a time the model learns only from a read */
  int job;
  int abort_unsure;
  int outcome_known;
  int irq_stamp_done;
  int irq_stamp_failed;
  gmb_slv_outcome outcome;

  /* SLV_STATUS and the result registers */
  int done;
  int result;
  int result_known;
  uint32_t reg_delay;
  uint32_t reg_mse;
  uint32_t reg_failed;
  uint32_t reg_residual;
  uint32_t reg_scale;

  /* sequencer */
  int tseq_busy;
  int tseq_done;
  int tseq_failed;
  int tseq_step;
  int tseq_restarts;
  int tseq_first;
  int tseq_last;
  uint32_t tseq_data;
  uint32_t tseq_irq_enable;
  gmb_irq_bit_t tseq_irq[TSEQ_IRQ_BITS];

  /* DATA: waiting for the new frame (0) or for the loading swap (1), and the
     line's samples since the sequencer wrote FRAME */
  int data_stage;
  int data_samples;

  /* REFERENCE: the line's sequence number when the reference was requested */
  int reference_seq;

  /* control's lock flag, and the tracker's lock and loss counts it has taken in */
  int lock_flag;
  int counted_locked;
  int locks_taken;
  int losses_taken;
} train_line_t;

static train_line_t train[GMB_M_LINES_MAX];

void gmb_train_reset(void) {
  int line;
  memset(train, 0, sizeof train);
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    train[line].cfg0 = GMB_SLV_CFG0_RESET;
    train[line].cfg1 = GMB_SLV_CFG1_RESET;
    train[line].exp1 = GMB_SLV_EXP1_RESET;
    train[line].result_known = 1;
    train[line].counted_locked = 1;
    train[line].tseq_data = GMB_FIELD_PUT(gmb_m.log2n_max, GMB_TSEQ_DATA_LOG2N);
  }
}

int gmb_slv_in_flight(int line) { return train[line].job == JOB_FLIGHT; }

int gmb_tseq_busy(int line) { return train[line].tseq_busy; }

/* A line's solver job or training sequence holds its correlations and inactive bank */
int gmb_train_holds(int line) { return gmb_slv_in_flight(line) || gmb_tseq_busy(line); }

uint32_t gmb_train_irq_unknown(int line) {
  uint32_t mask = 0;
  if (train[line].job == JOB_FLIGHT)
    mask |= GMB_LINE_IRQ_SLV_DONE_MASK | GMB_LINE_IRQ_SLV_FAILED_MASK;
  if (train[line].tseq_busy && gmb_m.line[line].bank_settle > 0) mask |= GMB_LINE_IRQ_TSEQ_DONE_MASK;
  return mask;
}

/* Job start: the outcome follows from the correlation words at once */
static void job_start(int line) {
  train_line_t *state = &train[line];
  gmb_slv_job job;
  long long words[GMB_SLV_COR_WORDS];
  int entry;
  int quiescent;
  int settled = 1;

  state->job = JOB_FLIGHT;
  state->abort_unsure = 0;
  state->done = 0;
  state->outcome_known = 0;
  state->irq_stamp_done = gmb_m.line[line].irq[GMB_IRQ_SLV_DONE].clears;
  state->irq_stamp_failed = gmb_m.line[line].irq[GMB_IRQ_SLV_FAILED].clears;

  job.taps = (int)GMB_FIELD_GET(state->cfg0, GMB_SLV_CFG0_TAPS);
  job.window = (int)GMB_FIELD_GET(state->cfg0, GMB_SLV_CFG0_WINDOW);
  job.delays = (int)GMB_FIELD_GET(state->cfg0, GMB_SLV_CFG0_DELAYS);
  job.delay0 = (int)GMB_FIELD_GET(state->cfg1, GMB_SLV_CFG1_DELAY0);
  job.iterations = (int)GMB_FIELD_GET(state->cfg1, GMB_SLV_CFG1_ITERATIONS);
  job.cor_exp = (int)GMB_FIELD_GET(state->exp0, GMB_SLV_EXP0_COR_EXP);
  job.rxx_exp = (int)GMB_FIELD_GET(state->exp0, GMB_SLV_EXP0_RXX_EXP);
  job.load_exp = (int)GMB_FIELD_GET(state->exp1, GMB_SLV_EXP1_LOAD_EXP);
  job.shift_exp = (int)GMB_FIELD_GET(state->exp1, GMB_SLV_EXP1_SHIFT_EXP);
  job.pivot_exp = (int)GMB_FIELD_GET(state->exp1, GMB_SLV_EXP1_PIVOT_EXP);

  /* A job starts only after the correlator's last write-back has landed, so it
     reads the settled words. The APB view would call a word unknown while an
     older value might still be read, which is never the case for the solver. */
  quiescent = gmb_m.quiescent;
  gmb_m.quiescent = 1;
  for (entry = 0; entry < GMB_SLV_COR_WORDS && settled; entry++) {
    int64_t values[2];
    settled = gmb_cor_word(line, entry, values) != 0;
    if (settled) words[entry] = values[0];
  }
  gmb_m.quiescent = quiescent;
  if (!settled) return;
  state->outcome_known = gmb_slv_solve(&job, words, GMB_SLV_BINARY32, &state->outcome) >= 0;
}

static uint32_t status_word(int busy, int done, int result) {
  return GMB_FIELD_PUT(busy, GMB_SLV_STATUS_BUSY) | GMB_FIELD_PUT(done, GMB_SLV_STATUS_DONE) |
         GMB_FIELD_PUT(result, GMB_SLV_STATUS_RESULT);
}

/* Sequencer steps */
static void step_begin(int line, int step);

static void tseq_irq_event(int line, int bit) {
  gmb_irq_bit_t *irq = &train[line].tseq_irq[bit];
  gmb_irq_event(irq, irq->clears);
}

static void line_irq_event(int line, int bit) {
  gmb_irq_bit_t *irq = &gmb_m.line[line].irq[bit];
  gmb_irq_event(irq, irq->clears);
}

static void step_fail(int line) {
  train_line_t *state = &train[line];
  state->tseq_busy = 0;
  state->tseq_failed = 1;
  state->tseq_done = 1;
  tseq_irq_event(line, 8 + state->tseq_step - 1);
  line_irq_event(line, GMB_IRQ_TSEQ_FAILED);
}

/* Step s + 1 issues its command in the cycle after step s ends */
static void step_end(int line) {
  train_line_t *state = &train[line];
  tseq_irq_event(line, state->tseq_step - 1);
  if (state->tseq_step == state->tseq_last) {
    state->tseq_busy = 0;
    state->tseq_done = 1;
    line_irq_event(line, GMB_IRQ_TSEQ_DONE);
    return;
  }
  step_begin(line, state->tseq_step + 1);
}

/* Job end as the block reports it. Taps go to the bank that is inactive now,
   since a switch is refused while the job is in flight. */
static void job_end(int line, int aborted) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];
  const gmb_slv_outcome *outcome = &state->outcome;

  state->job = JOB_NONE;
  state->done = 1;
  state->reg_delay = state->reg_mse = state->reg_failed = 0;
  state->reg_residual = state->reg_scale = 0;
  if (aborted) {
    state->result = GMB_SLV_RESULT_ABORTED;
    state->result_known = 1;
    return;
  }
  if (!state->outcome_known) {
    if (state->tseq_busy)
      gmb_model_error("line %d: the sequencer's solver job ended, but its correlation words "
                      "are not all known, so its result and the sequence cannot be checked",
                      line);
    state->result_known = 0;
    gmb_model_skip(GMB_SKIP_SLV_UNKNOWN);
    regs->irq[GMB_IRQ_SLV_DONE].state = GMB_BIT_UNKNOWN;
    regs->irq[GMB_IRQ_SLV_FAILED].state = GMB_BIT_UNKNOWN;
    return;
  }
  state->result = outcome->status;
  state->result_known = 1;
  if (outcome->status == GMB_SLV_OK || outcome->status == GMB_SLV_ALL_FAILED)
    state->reg_failed = outcome->failed;
  if (outcome->status == GMB_SLV_OK) {
    int tap;
    int taps = (int)GMB_FIELD_GET(state->cfg0, GMB_SLV_CFG0_TAPS);
    state->reg_delay = GMB_FIELD_PUT((uint32_t)outcome->delay, GMB_SLV_DELAY_DELAY) |
                       GMB_FIELD_PUT((uint32_t)outcome->delay_index, GMB_SLV_DELAY_INDEX);
    state->reg_mse = gmb_slv_fp_bits(outcome->mse);
    state->reg_residual = gmb_slv_fp_bits(outcome->residual);
    state->reg_scale = (uint32_t)outcome->tap_scale;
    for (tap = 0; tap < GMB_M_TEQ_TAPS; tap++)
      regs->teq_tap[regs->active_bank ^ 1][tap] = tap < taps ? outcome->taps[tap] : 0;
    gmb_irq_event(&regs->irq[GMB_IRQ_SLV_DONE], state->irq_stamp_done);
  } else {
    gmb_irq_event(&regs->irq[GMB_IRQ_SLV_FAILED], state->irq_stamp_failed);
  }

  /* the sequencer moves on in the same cycle */
  if (state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_SOLVE) {
    if (outcome->status != GMB_SLV_OK)
      step_fail(line);
    else
      step_end(line);
  }
}

/* Lock as the sequencer sees it */
static int counts_locked(int line) {
  return !(gmb_m.line[line].ctrl & GMB_CTRL_TRACK_MASK) || train[line].lock_flag;
}

/* LOCK ends once the line counts as locked, and CORRELATE starts its job
   again on every cycle in which the line stops counting as locked */
static void lock_changed(int line) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];
  int locked = counts_locked(line);
  int was_locked = state->counted_locked;

  state->counted_locked = locked;
  if (!state->tseq_busy) return;
  if (state->tseq_step == GMB_TSEQ_STEP_LOCK && locked) {
    step_end(line);
  } else if (state->tseq_step == GMB_TSEQ_STEP_CORRELATE && was_locked && !locked) {
    gmb_cor_start(line, regs->cor_cfg0, regs->cor_cfg1);
    if (state->tseq_restarts < RESTARTS_MAX) state->tseq_restarts++;
  }
}

/* Lock pulses the tracker model made since the last look. The block's pulse
   leaves the tracker well after the symbol's last kept sample, and so after
   the next sample of the line has reached the correlator. The model takes
   it in at that next sample, or at an APB write made with the line held. */
static int lock_pending(int line) {
  int updates;
  int requests;
  int locks;
  int losses;
  gmb_track_counts(line, &updates, &requests, &locks, &losses);
  return locks != train[line].locks_taken || losses != train[line].losses_taken;
}

static void take_lock_events(int line) {
  train_line_t *state = &train[line];
  int updates;
  int requests;
  int locks;
  int losses;

  gmb_track_counts(line, &updates, &requests, &locks, &losses);
  if (locks != state->locks_taken) state->lock_flag = 1;
  if (losses != state->losses_taken) state->lock_flag = 0;
  state->locks_taken = locks;
  state->losses_taken = losses;
  lock_changed(line);
}

static void lock_clear(int line) {
  take_lock_events(line);
  train[line].lock_flag = 0;
  lock_changed(line);
}

static void step_begin(int line, int step) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];

  state->tseq_step = step;
  switch (step) {
    case GMB_TSEQ_STEP_LOCK:
      take_lock_events(line);
      if (state->tseq_step == GMB_TSEQ_STEP_LOCK && counts_locked(line)) step_end(line);
      return;
    case GMB_TSEQ_STEP_CORRELATE:
      gmb_cor_start(line, regs->cor_cfg0, regs->cor_cfg1);
      return;
    case GMB_TSEQ_STEP_SOLVE:
      job_start(line);
      return;
    case GMB_TSEQ_STEP_SWITCH:
      regs->bank_pending = 1;
      regs->offset_pending = 1;
      regs->offset_value =
          (int)((GMB_FIELD_GET(state->reg_delay, GMB_SLV_DELAY_DELAY) + state->tseq_cfg) &
                GMB_TSEQ_CFG_ADJUST_MASK);
      return;
    case GMB_TSEQ_STEP_AVERAGE:
      regs->feq_train = (regs->feq_train & ~GMB_FEQ_TRAIN_EPOCH_MASK) |
                        GMB_FIELD_PUT(regs->epoch, GMB_FEQ_TRAIN_EPOCH);
      gmb_regs_feq_start(line, 1, 0);
      return;
    case GMB_TSEQ_STEP_REFERENCE:
      /* The block sends it about 36 cycles after the model, so data symbols
         committed in between may still go out ahead of it */
      gmb_framer_ref_send(line);
      regs->tail->strict = 0;
      state->reference_seq = regs->seq;
      return;
    default:
      regs->frame = GMB_FIELD_PUT(GMB_FIELD_GET(state->tseq_data, GMB_TSEQ_DATA_LOG2N),
                                  GMB_FRAME_LOG2N) |
                    GMB_FIELD_PUT(GMB_FIELD_GET(state->tseq_data, GMB_TSEQ_DATA_CE), GMB_FRAME_CE);
      state->data_stage = 0;
      state->data_samples = 0;
      return;
  }
}

static void set_adapt(int line) {
  gmb_line_t *regs = &gmb_m.line[line];
  if (!(train[line].tseq_data & GMB_TSEQ_DATA_ADAPT_MASK)) return;
  regs->ctrl |= GMB_CTRL_ADAPT_MASK;
  regs->adapt_recent = 1;
}

/* FEQ events of the line, from the FEQ model */
void gmb_train_feq_averaged(int line) {
  train_line_t *state = &train[line];
  if (state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_AVERAGE) step_end(line);
}

void gmb_train_feq_trained(int line) {
  train_line_t *state = &train[line];
  if (state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_REFERENCE) step_end(line);
}

void gmb_train_feq_swapped(int line) {
  train_line_t *state = &train[line];
  if (!state->tseq_busy || state->tseq_step != GMB_TSEQ_STEP_DATA || state->data_stage != 1)
    return;
  set_adapt(line);
  step_end(line);
}

/* The testbench has held the line's samples since before the DATA step
   began, so the block's FRAME write came before the line's next sample */
void gmb_train_line_held(int line) {
  train_line_t *state = &train[line];
  if (state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_DATA && state->data_stage == 0)
    state->data_samples = DATA_FRAME_GUARD + 1;
}

/* A change of ENABLE and TRACK both set clears the flag, and a cleared
   ENABLE fails the running step on the next edge */
void gmb_train_ctrl(int line, uint32_t old_ctrl, uint32_t new_ctrl) {
  uint32_t both = GMB_CTRL_ENABLE_MASK | GMB_CTRL_TRACK_MASK;
  take_lock_events(line);
  if (((old_ctrl & both) == both) != ((new_ctrl & both) == both)) train[line].lock_flag = 0;
  lock_changed(line);
  if (train[line].tseq_busy && (old_ctrl & GMB_CTRL_ENABLE_MASK) &&
      !(new_ctrl & GMB_CTRL_ENABLE_MASK))
    step_fail(line);
}

void gmb_train_pilot_write(int line) { lock_clear(line); }

/* Abort: the job and the sequence end without an event */
void gmb_train_soft_reset(int line) {
  train_line_t *state = &train[line];
  if (state->job == JOB_FLIGHT) state->abort_unsure = 1;
  state->tseq_busy = 0;
  lock_clear(line);
}

/* Called after every sample of the line: lock events, and the steps that end on the line's samples */
void gmb_train_sample(int line, int period_start) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];
  int frame_applied = period_start && (regs->period_events & FRAME_EVENT);
  uint32_t known;

  take_lock_events(line);
  if (frame_applied) lock_clear(line);
  if (!state->tseq_busy) return;

  switch (state->tseq_step) {
    case GMB_TSEQ_STEP_CORRELATE:
      if (gmb_cor_busy(line) == 1) return;
      if (gmb_cor_status(line, &known) & GMB_COR_STATUS_SATURATED_MASK)
        step_fail(line);
      else
        step_end(line);
      return;

    case GMB_TSEQ_STEP_SOLVE:
      if (state->job == JOB_FLIGHT && period_start &&
          state->tseq_last > (int)GMB_TSEQ_STEP_SOLVE &&
          (!state->outcome_known || state->outcome.status == GMB_SLV_OK))
        gmb_model_error("line %d: a period started while the sequencer's solver job was in flight "
                        "and its end unseen, so the switch period is unknown",
                        line);
      return;

    case GMB_TSEQ_STEP_SWITCH:
      if (!regs->bank_pending && !regs->offset_pending) step_end(line);
      return;

    /* a reference symbol lost after the framer ends the wait 16 periods on */
    case GMB_TSEQ_STEP_REFERENCE:
      if (period_start &&
          ((regs->seq - state->reference_seq) & GMB_SEQ_MASK) >= REFERENCE_PERIODS_MAX)
        step_fail(line);
      return;

    case GMB_TSEQ_STEP_DATA:
      if (state->data_stage != 0) return;
      state->data_samples++;
      if (!frame_applied) return;
      if (state->data_samples <= DATA_FRAME_GUARD)
        gmb_model_error("line %d: the DATA step's frame applied %d samples after the model's "
                        "FRAME write, so the block may apply it a period later",
                        line, state->data_samples);
      if (state->tseq_data & GMB_TSEQ_DATA_SWAP_MASK) {
        regs->load_swap = (uint32_t)regs->seq;
        regs->load_armed = 1;
        regs->load_target = regs->seq;
        state->data_stage = 1;
        return;
      }
      /* the first symbol the FEQ starts after this edge may begin on either side of it */
      if ((state->tseq_data & GMB_TSEQ_DATA_ADAPT_MASK) && !gmb_m.quiescent) {
        memset(regs->coef_known, 0, sizeof regs->coef_known);
        gmb_model_skip(GMB_SKIP_FEQ_RACE);
      }
      set_adapt(line);
      step_end(line);
      return;

    default:
      return;
  }
}

/* Interrupt status of the sequencer for IRQ_LINES: the enabled bits that are set or unknown */
void gmb_train_irq_lines(int line, uint32_t *set, uint32_t *unknown) {
  train_line_t *state = &train[line];
  int bit;
  *set = 0;
  *unknown = 0;
  for (bit = 0; bit < TSEQ_IRQ_BITS; bit++) {
    if (!(state->tseq_irq_enable & (1u << bit))) continue;
    if (state->tseq_irq[bit].state == GMB_BIT_SET) *set |= 1u << bit;
    if (state->tseq_irq[bit].state == GMB_BIT_UNKNOWN) *unknown |= 1u << bit;
  }
}

/* Sequencer start: FIRST and LAST after the zero rule, and the refusals of each range */
static int tseq_refusal(int line, int first, int last, int *unsure) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];
  int cor = gmb_cor_busy(line);
  uint32_t frame_in_use = GMB_FIELD_PUT(regs->log2n, GMB_FRAME_LOG2N) |
                          GMB_FIELD_PUT(regs->ce, GMB_FRAME_CE);
  uint32_t data_frame = GMB_FIELD_PUT(GMB_FIELD_GET(state->tseq_data, GMB_TSEQ_DATA_LOG2N),
                                      GMB_FRAME_LOG2N) |
                        GMB_FIELD_PUT(GMB_FIELD_GET(state->tseq_data, GMB_TSEQ_DATA_CE),
                                      GMB_FRAME_CE);
  int average = first <= (int)GMB_TSEQ_STEP_AVERAGE && last >= (int)GMB_TSEQ_STEP_AVERAGE;
  int reference = first <= (int)GMB_TSEQ_STEP_REFERENCE && last >= (int)GMB_TSEQ_STEP_REFERENCE;
  int data = last >= (int)GMB_TSEQ_STEP_DATA;

  *unsure = 0;
  if (state->tseq_busy || state->job == JOB_FLIGHT || regs->bank_pending ||
      regs->offset_pending || cor > 0 || !(regs->ctrl & GMB_CTRL_ENABLE_MASK) || first > last)
    return 1;
  if (average && (regs->train_busy || regs->epower_busy)) return 1;
  if (reference && regs->ref_pending && !regs->ref_pending_unsure) return 1;
  if (first == (int)GMB_TSEQ_STEP_REFERENCE && !regs->train_averaged && !regs->train_unsure)
    return 1;
  if (last >= (int)GMB_TSEQ_STEP_AVERAGE && regs->frame != frame_in_use) return 1;
  if (data && (state->tseq_data & GMB_TSEQ_DATA_SWAP_MASK) && regs->load_armed) return 1;
  if (data && data_frame == regs->frame) return 1;

  if (cor < 0 || regs->bank_settle > 0) *unsure = 1;
  if (average && (regs->train_unsure || regs->epower_unsure)) *unsure = 1;
  if (reference && regs->ref_pending_unsure) *unsure = 1;
  if (first == (int)GMB_TSEQ_STEP_REFERENCE && regs->train_unsure) *unsure = 1;
  return 0;
}

/* Registers from 0x080 to 0x0C4. Returns 0 for an offset outside them. */
int gmb_train_register(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                       uint32_t seen, int pslverr_seen, gmb_expect_t *expect) {
  train_line_t *state = &train[line];
  gmb_line_t *regs = &gmb_m.line[line];
  int full = strb == 0xF;
  uint32_t *reg = NULL;
  uint32_t fields = 0;
  uint32_t value;
  int busy = state->job == JOB_FLIGHT || state->tseq_busy;

  /* at a quiescent point the DATA step's own FRAME write has long been made */
  if (gmb_m.quiescent && state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_DATA)
    state->data_samples = DATA_FRAME_GUARD + 1;

  switch (offset) {
    case GMB_SLV_CFG0:
      reg = &state->cfg0;
      fields = GMB_SLV_CFG0_TAPS_MASK | GMB_SLV_CFG0_WINDOW_MASK | GMB_SLV_CFG0_DELAYS_MASK;
      break;
    case GMB_SLV_CFG1:
      reg = &state->cfg1;
      fields = GMB_SLV_CFG1_DELAY0_MASK | GMB_SLV_CFG1_ITERATIONS_MASK;
      break;
    case GMB_SLV_EXP0:
      reg = &state->exp0;
      fields = GMB_SLV_EXP0_COR_EXP_MASK | GMB_SLV_EXP0_RXX_EXP_MASK;
      break;
    case GMB_SLV_EXP1:
      reg = &state->exp1;
      fields = GMB_SLV_EXP1_LOAD_EXP_MASK | GMB_SLV_EXP1_SHIFT_EXP_MASK | GMB_SLV_EXP1_PIVOT_EXP_MASK;
      break;
    case GMB_TSEQ_CFG:
      reg = &state->tseq_cfg;
      fields = GMB_TSEQ_CFG_ADJUST_MASK;
      break;
    case GMB_TSEQ_DATA:
      reg = &state->tseq_data;
      fields = GMB_TSEQ_DATA_LOG2N_MASK | GMB_TSEQ_DATA_CE_MASK | GMB_TSEQ_DATA_SWAP_MASK |
               GMB_TSEQ_DATA_ADAPT_MASK;
      busy = state->tseq_busy;
      break;
    default:
      break;
  }

  /* job and sequencer registers */
  if (reg) {
    if (!write) {
      gmb_expect_value(expect, *reg);
      return 1;
    }
    value = ((*reg & ~gmb_strobe_mask(strb)) | (wdata & gmb_strobe_mask(strb))) & fields;
    if (offset == GMB_SLV_CFG0 && !gmb_cor_cfg0_valid(value)) {
      expect->error = 1;
      return 1;
    }
    if (offset == GMB_SLV_CFG1 && GMB_FIELD_GET(value, GMB_SLV_CFG1_ITERATIONS) == 0) {
      expect->error = 1;
      return 1;
    }
    if (offset == GMB_TSEQ_DATA &&
        (GMB_FIELD_GET(value, GMB_TSEQ_DATA_LOG2N) < GMB_FRAME_LOG2N_MIN ||
         GMB_FIELD_GET(value, GMB_TSEQ_DATA_LOG2N) > (uint32_t)gmb_m.log2n_max ||
         GMB_FIELD_GET(value, GMB_TSEQ_DATA_CE) > GMB_FRAME_CE_MAX)) {
      expect->error = 1;
      return 1;
    }
    if (busy) {
      expect->error = 1;
      return 1;
    }
    *reg = value;
    return 1;
  }

  switch (offset) {
    case GMB_SLV_CMD: {
      int cor = gmb_cor_busy(line);
      if (!write) {
        gmb_expect_value(expect, 0);
        return 1;
      }
      if (!full) {
        expect->error = 1;
        return 1;
      }
      if (!(wdata & GMB_SLV_CMD_START_MASK)) return 1;
      if (busy || regs->bank_pending || cor > 0) {
        expect->error = 1;
        return 1;
      }
      if (cor < 0 || regs->bank_settle > 0) {
        gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
        expect->error = -1;
        if (pslverr_seen) return 1;
      }
      job_start(line);
      return 1;
    }

    case GMB_TSEQ_CMD: {
      int first = (int)GMB_FIELD_GET(wdata, GMB_TSEQ_CMD_FIRST);
      int last = (int)GMB_FIELD_GET(wdata, GMB_TSEQ_CMD_LAST);
      int unsure;
      if (!write) {
        gmb_expect_value(expect, 0);
        return 1;
      }
      if (!full) {
        expect->error = 1;
        return 1;
      }
      if (!(wdata & GMB_TSEQ_CMD_START_MASK)) return 1;
      if (first == 0) first = GMB_TSEQ_FIRST_DEFAULT;
      if (last == 0) last = GMB_TSEQ_LAST_DEFAULT;
      if (tseq_refusal(line, first, last, &unsure)) {
        expect->error = 1;
        return 1;
      }
      if (unsure) {
        gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
        expect->error = -1;
        if (pslverr_seen) return 1;
      }
      state->tseq_busy = 1;
      state->tseq_done = 0;
      state->tseq_failed = 0;
      state->tseq_restarts = 0;
      state->tseq_first = first;
      state->tseq_last = last;
      step_begin(line, first);

      /* DATA run alone writes FRAME with this write, like firmware would */
      if (state->tseq_busy && state->tseq_step == GMB_TSEQ_STEP_DATA)
        state->data_samples = DATA_FRAME_GUARD + 1;
      return 1;
    }

    case GMB_SLV_STATUS: {
      uint32_t before = status_word(1, 0, state->result);
      if (write) {
        expect->error = 1;
        return 1;
      }
      if (state->job != JOB_FLIGHT) {
        gmb_expect_value(expect, status_word(0, state->done, state->result));
        if (!state->result_known) expect->known &= ~GMB_SLV_STATUS_RESULT_MASK;
        return 1;
      }

      /* still running, or ended since the last look */
      if (seen & GMB_SLV_STATUS_BUSY_MASK) {
        gmb_expect_value(expect, before);
        if (!state->result_known) expect->known &= ~GMB_SLV_STATUS_RESULT_MASK;
        return 1;
      }
      if (state->abort_unsure &&
          GMB_FIELD_GET(seen, GMB_SLV_STATUS_RESULT) == GMB_SLV_RESULT_ABORTED) {
        job_end(line, 1);
      } else if (state->abort_unsure && !state->outcome_known) {
        job_end(line, 0);
        state->result_known = 0;
      } else {
        job_end(line, 0);
      }
      gmb_expect_value(expect, status_word(0, 1, state->result));
      if (!state->result_known) expect->known &= ~GMB_SLV_STATUS_RESULT_MASK;
      return 1;
    }

    case GMB_SLV_DELAY:
    case GMB_SLV_MSE:
    case GMB_SLV_FAILED:
    case GMB_SLV_RESIDUAL:
    case GMB_SLV_SCALE:
      if (write) {
        expect->error = 1;
        return 1;
      }
      value = offset == GMB_SLV_DELAY      ? state->reg_delay
              : offset == GMB_SLV_MSE      ? state->reg_mse
              : offset == GMB_SLV_FAILED   ? state->reg_failed
              : offset == GMB_SLV_RESIDUAL ? state->reg_residual
                                           : state->reg_scale;
      gmb_expect_value(expect, value);
      if (state->job == JOB_FLIGHT || !state->result_known) {
        expect->known = 0;
        gmb_model_skip(GMB_SKIP_SLV_UNKNOWN);
      }
      return 1;

    case GMB_TSEQ_STATUS: {
      int step = state->tseq_step;
      if (write) {
        expect->error = 1;
        return 1;
      }

      /* the block may have ended the job first: its sequencer then shows a later step */
      if (state->tseq_busy && step == GMB_TSEQ_STEP_SOLVE && state->job == JOB_FLIGHT &&
          (GMB_FIELD_GET(seen, GMB_TSEQ_STATUS_STEP) > GMB_TSEQ_STEP_SOLVE ||
           !(seen & GMB_TSEQ_STATUS_BUSY_MASK))) {
        job_end(line, 0);
        step = state->tseq_step;
      }
      gmb_expect_value(expect, GMB_FIELD_PUT(state->tseq_busy, GMB_TSEQ_STATUS_BUSY) |
                                   GMB_FIELD_PUT(state->tseq_done, GMB_TSEQ_STATUS_DONE) |
                                   GMB_FIELD_PUT(state->tseq_failed, GMB_TSEQ_STATUS_FAILED) |
                                   GMB_FIELD_PUT(step, GMB_TSEQ_STATUS_STEP) |
                                   GMB_FIELD_PUT(state->tseq_restarts, GMB_TSEQ_STATUS_RESTARTS));

      /* Steps that end on the correlator, the TEQ, the FEQ or the timing stage
         end in the block some cycles after the model. Only LOCK without a
         pending pulse and SOLVE, which the reads themselves pace, are exact
         while traffic runs. */
      if (!gmb_m.quiescent && !(state->tseq_busy && step == GMB_TSEQ_STEP_SOLVE) &&
          !(state->tseq_busy && step == GMB_TSEQ_STEP_LOCK))
        expect->known &= ~(GMB_TSEQ_STATUS_STEP_MASK | GMB_TSEQ_STATUS_BUSY_MASK |
                           GMB_TSEQ_STATUS_DONE_MASK | GMB_TSEQ_STATUS_FAILED_MASK);
      if (state->tseq_busy && step == GMB_TSEQ_STEP_SOLVE && gmb_cor_busy(line) < 0)
        expect->known &= ~GMB_TSEQ_STATUS_STEP_MASK;
      if (state->tseq_busy && step == GMB_TSEQ_STEP_LOCK && lock_pending(line))
        expect->known &= ~GMB_TSEQ_STATUS_STEP_MASK;
      if (regs->bank_settle > 0)
        expect->known &= ~(GMB_TSEQ_STATUS_STEP_MASK | GMB_TSEQ_STATUS_BUSY_MASK |
                           GMB_TSEQ_STATUS_DONE_MASK);

      /* a tracker pulse reaches the block's count later than the model's */
      if (!gmb_m.quiescent && state->tseq_busy && step == GMB_TSEQ_STEP_CORRELATE &&
          (regs->ctrl & GMB_CTRL_TRACK_MASK))
        expect->known &= ~GMB_TSEQ_STATUS_RESTARTS_MASK;
      if (expect->known != 0xFFFFFFFFu) gmb_model_skip(GMB_SKIP_SLV_UNKNOWN);
      return 1;
    }

    case GMB_TSEQ_IRQ_STATUS: {
      int bit;
      if (write) {
        for (bit = 0; bit < TSEQ_IRQ_BITS; bit++)
          if (wdata & gmb_strobe_mask(strb) & GMB_TSEQ_IRQ_ALL_MASK & (1u << bit))
            gmb_irq_clear(&state->tseq_irq[bit]);
        return 1;
      }
      gmb_expect_value(expect, 0);
      expect->known = ~GMB_TSEQ_IRQ_ALL_MASK;
      for (bit = 0; bit < TSEQ_IRQ_BITS; bit++) {
        if (state->tseq_irq[bit].state == GMB_BIT_UNKNOWN) continue;
        expect->known |= 1u << bit;
        if (state->tseq_irq[bit].state == GMB_BIT_SET) expect->data |= 1u << bit;
      }
      if (!gmb_m.quiescent) {
        expect->known = 0;
        gmb_model_skip(GMB_SKIP_TIMED_READ);
      }
      return 1;
    }

    case GMB_TSEQ_IRQ_ENABLE:
      if (write)
        state->tseq_irq_enable =
            ((state->tseq_irq_enable & ~gmb_strobe_mask(strb)) | (wdata & gmb_strobe_mask(strb))) &
            GMB_TSEQ_IRQ_ALL_MASK;
      else
        gmb_expect_value(expect, state->tseq_irq_enable);
      return 1;

    default:
      return 0;
  }
}

/* A sequence that goes on to FEQ training owns the line's frame, loading swap and FEQ training */
int gmb_tseq_holds_feq(int line) {
  return train[line].tseq_busy && train[line].tseq_last >= (int)GMB_TSEQ_STEP_AVERAGE;
}
