/* Model state, reset, quiescent points and the final summary */

#include <math.h>
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"

gmb_model_t gmb_m;

static const char *const skip_reason[GMB_SKIP_REASONS] = {
    "register read whose value depends on cycle timing (not quiescent)",
    "table entry never written since power-up",
    "AFE overrun, not visible at transaction level",
    "rotor slope from the tracker (CTRL.TRACK set at commit)",
    "FEQ coefficient changed by adaptation (CTRL.ADAPT)",
    "bit loading entry never written since power-up",
    "refusal racing a soft reset or a bank switch, outcome taken from the block",
    "reference window word never written",
    "drop count with an open symbol whose admission is not visible",
    "FEQ command or register change racing the line's own symbols",
    "correlator state that the block reaches after the model",
    "solver job whose end or result the model cannot know yet",
};

/* Messages */
void gmb_model_error(const char *format, ...) {
  va_list args;
  gmb_m.errors++;
  if (gmb_m.verbose_left <= 0) return;
  gmb_m.verbose_left--;
  fputs("gmb_model: ERROR ", stdout);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  fputc('\n', stdout);
  if (gmb_m.verbose_left == 0) puts("gmb_model: further errors are counted, not printed");
  fflush(stdout);
}

void gmb_model_skip(int reason) { gmb_m.skipped[reason]++; }

/* Interrupt status bits
   An event seen by the model before a clear may reach the block after it,
   because the block sees AFE samples and returned tones a few cycles later.
   Such a bit becomes unknown until the next clear at a quiescent point. */
void gmb_irq_event(gmb_irq_bit_t *bit, int stamp) {
  if (stamp == bit->clears)
    bit->state = GMB_BIT_SET;
  else if (bit->state != GMB_BIT_SET)
    bit->state = GMB_BIT_UNKNOWN;
}

void gmb_irq_clear(gmb_irq_bit_t *bit) {
  if (gmb_m.quiescent || bit->state == GMB_BIT_CLEAR)
    bit->state = GMB_BIT_CLEAR;
  else
    bit->state = GMB_BIT_UNKNOWN;
  bit->clears++;
}

/* Small helpers */
int gmb_n_max(void) { return 1 << gmb_m.log2n_max; }

int gmb_line_valid(int line) { return line >= 0 && line < gmb_m.num_lines; }

uint32_t gmb_sat_inc(uint32_t count) { return count == UINT32_MAX ? count : count + 1; }

/* Build and reset */
void gmb_m_init(int num_lines, int log2n_max, int samples_per_beat) {
  int line;

  gmb_framer_reset();
  memset(&gmb_m, 0, sizeof gmb_m);
  if (num_lines < 1 || num_lines > GMB_M_LINES_MAX || log2n_max < GMB_M_LOG2N_MIN ||
      log2n_max > GMB_M_LOG2N_MAX || samples_per_beat < 1 || samples_per_beat > 2) {
    printf("gmb_model: ERROR bad build %d lines, log2 N_max %d, %d samples per beat\n", num_lines,
           log2n_max, samples_per_beat);
    gmb_m.errors++;
    num_lines = 1;
    log2n_max = GMB_M_LOG2N_MAX;
    samples_per_beat = 2;
  }
  gmb_m.num_lines = num_lines;
  gmb_m.log2n_max = log2n_max;
  gmb_m.samples_per_beat = samples_per_beat;
  gmb_m.verbose_left = 50;

  /* RAM contents are unknown until firmware writes them */
  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    gmb_line_t *state = &gmb_m.line[line];
    memset(state->load_known, 0, sizeof state->load_known);
    memset(state->ref_known, 0, sizeof state->ref_known);
    memset(state->coef_known, 0, sizeof state->coef_known);
    memset(state->acc_known, 0, sizeof state->acc_known);
  }
  gmb_m_reset();
}

void gmb_m_reset(void) {
  int line;
  int bit;

  gmb_framer_reset();
  gmb_feq_reset();
  gmb_cor_reset();
  gmb_train_reset();
  gmb_track_reset();

  gmb_m.scratch = 0;
  gmb_m.girq_enable = 0;
  for (bit = 0; bit < GMB_GIRQ_BITS; bit++) gmb_m.girq[bit].state = GMB_BIT_CLEAR;
  gmb_m.desc_skipped_count = 0;
  gmb_m.sym_unmatched_count = 0;
  gmb_m.sym_short_count = 0;
  gmb_m.sym_long_count = 0;
  gmb_m.rec_missing_count = 0;
  gmb_m.staging = 0;
  gmb_m.snapshot[0] = 0;
  gmb_m.snapshot_count = 1;

  for (line = 0; line < GMB_M_LINES_MAX; line++) {
    gmb_line_t *state = &gmb_m.line[line];

    state->ctrl = 0;
    state->frame = (uint32_t)gmb_m.log2n_max;
    state->teq_shift = 0;
    state->slope = 0;
    state->vcxo = 0;
    state->load_swap = 0;
    state->irq_enable = 0;
    state->feq_adapt = 0;
    state->feq_epower = 0;
    state->feq_train = 0;
    state->feq_scale = 0;
    state->cor_cfg0 = GMB_COR_CFG0_RESET;
    state->cor_cfg1 = 0;
    for (bit = 0; bit < GMB_IRQ_LINE_BITS; bit++) state->irq[bit].state = GMB_BIT_CLEAR;

    /* TEQ banks and gains are flops, reset like any register, gains to unity */
    memset(state->teq_tap, 0, sizeof state->teq_tap);
    for (bit = 0; bit < 16; bit++) state->gain[bit] = (int)GMB_FEQ_GAIN_UNITY;

    state->drop_count = 0;
    state->sent_count = 0;
    state->stuff_refused_count = 0;
    state->abandoned = 0;
    state->flushed = 0;
    state->load_bank = 0;
    state->load_armed = 0;
    state->load_target = 0;
  }
}

void gmb_m_quiescent(int yes) {
  gmb_m.quiescent = yes != 0;
  if (!gmb_m.quiescent) return;
  gmb_framer_resolve();
  gmb_feq_quiescent();
  gmb_cor_quiescent();
}

int gmb_m_checks(void) { return gmb_m.checks > INT32_MAX ? INT32_MAX : (int)gmb_m.checks; }

/* End of test */
int gmb_m_final(const int *drop_count_per_line) {
  int reason;

  gmb_m_quiescent(1);
  gmb_framer_final(drop_count_per_line);
  gmb_feq_final();
  if (gmb_track_errors() != 0)
    gmb_model_error("tracker model: %d error(s), see its messages", gmb_track_errors());

  printf("gmb_model: %ld checks, %ld errors\n", gmb_m.checks, gmb_m.errors);
  for (reason = 0; reason < GMB_SKIP_REASONS; reason++)
    if (gmb_m.skipped[reason] > 0)
      printf("gmb_model: skipped %ld checks: %s\n", gmb_m.skipped[reason], skip_reason[reason]);
  fflush(stdout);
  return gmb_m.errors > INT32_MAX ? INT32_MAX : (int)gmb_m.errors;
}
