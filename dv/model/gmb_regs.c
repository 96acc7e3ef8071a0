/* APB decode, register file and table windows */

#include <string.h>

#include "gmb_cor_model.h"
#include "gmb_model_int.h"
#include "gmb_train.h"

typedef gmb_expect_t expect_t;

uint32_t gmb_strobe_mask(int strb) {
  uint32_t mask = 0;
  int byte;
  for (byte = 0; byte < 4; byte++)
    if (strb & (1 << byte)) mask |= 0xFFu << (8 * byte);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, int strb) {
  uint32_t mask = gmb_strobe_mask(strb);
  return (old & ~mask) | (wdata & mask);
}

void gmb_expect_value(expect_t *expect, uint32_t data) {
  expect->data = data;
  expect->known = 0xFFFFFFFFu;
}

static void expect_choice(expect_t *expect, uint32_t low, uint32_t high) {
  if (expect->choices < 2) {
    expect->choice[expect->choices] = low;
    expect->choice_high[expect->choices] = high;
    expect->choices++;
  }
}

/* Low word of a two-word entry: an unknown one leaves the snapshot unknown */
static void expect_unknown_entry(expect_t *expect, int reason) {
  expect->keeps_snapshot = 1;
  expect->choices = 0;
  expect->known = 0;
  gmb_model_skip(reason);
}

/* High word: whatever the last low-word read kept */
static void expect_snapshot(expect_t *expect, int reason) {
  int index;
  if (gmb_m.snapshot_count == 0) {
    gmb_model_skip(reason);
    return;
  }
  for (index = 0; index < gmb_m.snapshot_count; index++)
    expect_choice(expect, gmb_m.snapshot[index], gmb_m.snapshot[index]);
}

static void timed_read(expect_t *expect) {
  if (!gmb_m.quiescent) {
    expect->known = 0;
    gmb_model_skip(GMB_SKIP_TIMED_READ);
  }
}

/* Interrupt status as a value and a mask of known bits */
static void irq_read(const gmb_irq_bit_t *bits, int count, uint32_t *value, uint32_t *known) {
  int bit;
  *value = 0;
  *known = 0;
  for (bit = 0; bit < count; bit++) {
    if (bits[bit].state == GMB_BIT_UNKNOWN) continue;
    *known |= 1u << bit;
    if (bits[bit].state == GMB_BIT_SET) *value |= 1u << bit;
  }
}

static void irq_write(gmb_irq_bit_t *bits, int count, uint32_t ones) {
  int bit;
  for (bit = 0; bit < count; bit++)
    if (ones & (1u << bit)) gmb_irq_clear(&bits[bit]);
}

static void line_irq_read(int line, uint32_t *value, uint32_t *known) {
  gmb_line_t *state = &gmb_m.line[line];

  irq_read(state->irq, GMB_IRQ_LINE_BITS, value, known);
  *known &= ~gmb_train_irq_unknown(line);

  /* the open symbol may have been dropped at its first kept sample */
  if (gmb_framer_open_symbol(line) && state->irq[GMB_IRQ_SYM_DROP].state != GMB_BIT_SET)
    *known &= ~GMB_LINE_IRQ_SYM_DROP_MASK;
}

static uint32_t line_status(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  uint32_t frame_in_use = GMB_FIELD_PUT(state->log2n, GMB_FRAME_LOG2N) |
                          GMB_FIELD_PUT(state->ce, GMB_FRAME_CE);

  return GMB_FIELD_PUT(state->active_bank, GMB_STATUS_ACTIVE_BANK) |
         GMB_FIELD_PUT(state->bank_pending, GMB_STATUS_BANK_PENDING) |
         GMB_FIELD_PUT(state->slip_pending, GMB_STATUS_SLIP_PENDING) |
         GMB_FIELD_PUT(state->stuff_pending, GMB_STATUS_STUFF_PENDING) |
         GMB_FIELD_PUT(state->offset_pending, GMB_STATUS_OFFSET_PENDING) |
         GMB_FIELD_PUT(state->frame != frame_in_use, GMB_STATUS_FRAME_PENDING) |
         GMB_FIELD_PUT(state->ref_pending, GMB_STATUS_REF_PENDING) |
         GMB_FIELD_PUT(state->load_armed, GMB_STATUS_LOAD_ARMED) |
         GMB_FIELD_PUT(state->load_bank, GMB_STATUS_ACTIVE_LOAD_BANK) |
         GMB_FIELD_PUT(state->train_busy, GMB_STATUS_TRAIN_BUSY) |
         GMB_FIELD_PUT(state->train_averaged, GMB_STATUS_TRAIN_AVERAGED) |
         GMB_FIELD_PUT(state->epower_busy, GMB_STATUS_EPOWER_BUSY) |
         GMB_FIELD_PUT(gmb_feq_coef_busy(line) == 1, GMB_STATUS_COEF_BUSY) |
         GMB_FIELD_PUT(state->gen, GMB_STATUS_GEN) | GMB_FIELD_PUT(state->epoch, GMB_STATUS_EPOCH);
}

/* A refusal the model may not be able to decide: 1, 0 or -1 for either */
static int refusal_for(int refuse, int unsure, int reason) {
  if (refuse) return 1;
  if (unsure) {
    gmb_model_skip(reason);
    return -1;
  }
  return 0;
}

static int refusal(int refuse, int unsure) {
  return refusal_for(refuse, unsure, GMB_SKIP_FEQ_RACE);
}

static int cor_refusal(int busy) { return refusal_for(busy > 0, busy < 0, GMB_SKIP_COR_TIMING); }

/* Outcome of a write that -1 leaves to the block */
static int accepted(expect_t *expect, int outcome, int pslverr_seen) {
  expect->error = outcome;
  if (outcome < 0) return !pslverr_seen;
  return !outcome;
}

static int line_enabled(int line) { return (gmb_m.line[line].ctrl & GMB_CTRL_ENABLE_MASK) != 0; }

void gmb_regs_feq_start(int line, int train, int epower) {
  gmb_line_t *state = &gmb_m.line[line];

  if (train) {
    state->train_busy = 1;
    state->train_averaged = 0;
    state->train_symbols = 0;
    state->train_zero_count = 0;
    state->acc_sums = 1;
  }
  if (epower) {
    state->epower_busy = 1;
    state->epower_symbols = 0;
    state->acc_sums = 0;
  }
}

/* Line registers */
static void line_register(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                          uint32_t seen, int pslverr_seen, expect_t *expect) {
  gmb_line_t *state = &gmb_m.line[line];
  int full = strb == 0xF;
  uint32_t value;
  uint32_t known;

  if (gmb_train_register(line, offset, write, wdata, strb, seen, pslverr_seen, expect)) return;

  switch (offset) {
    case GMB_CTRL:
      if (write) {
        uint32_t old = state->ctrl;
        state->ctrl = merge(old, wdata, strb) & GMB_CTRL_ALL_MASK;
        if ((state->ctrl ^ old) & GMB_CTRL_ENABLE_MASK)
          gmb_framer_enable(line, (state->ctrl & GMB_CTRL_ENABLE_MASK) != 0);
        gmb_track_ctrl(line, old, state->ctrl);
        gmb_train_ctrl(line, old, state->ctrl);
        if ((state->ctrl ^ old) & GMB_CTRL_ADAPT_MASK && !gmb_m.quiescent) {
          /* a symbol starting around the write may or may not adapt */
          memset(state->coef_known, 0, sizeof state->coef_known);
          gmb_model_skip(GMB_SKIP_FEQ_RACE);
        }
        if (state->ctrl & GMB_CTRL_ADAPT_MASK) state->adapt_recent = 1;
      } else {
        gmb_expect_value(expect, state->ctrl);
      }
      return;

    case GMB_CMD:
      if (!write) {
        gmb_expect_value(expect, 0);
        return;
      }
      if (!full) {
        expect->error = 1;
        return;
      }
      if (wdata & GMB_CMD_SOFT_RESET_MASK) {
        gmb_framer_soft_reset(line);
        gmb_feq_soft_reset(line);
        gmb_track_soft_reset(line);
        gmb_cor_soft_reset(line);
        gmb_train_soft_reset(line);
        return;
      }
      {
        int slip = (wdata & GMB_CMD_SLIP_MASK) != 0;
        int stuff = (wdata & GMB_CMD_STUFF_MASK) != 0;
        int bank = (wdata & GMB_CMD_BANK_SWITCH_MASK) != 0;
        int ref = (wdata & GMB_CMD_REF_SEND_MASK) != 0;
        int train = (wdata & GMB_CMD_TRAIN_START_MASK) != 0;
        int epower = (wdata & GMB_CMD_EPOWER_START_MASK) != 0;
        int refuse = 0;
        int unsure = 0;

        if ((slip || stuff) && (state->slip_pending || state->stuff_pending)) refuse = 1;
        if ((slip || stuff) && (state->ctrl & GMB_CTRL_TRACK_MASK)) refuse = 1;
        if (slip && stuff) refuse = 1;
        if (bank && (state->bank_pending || gmb_train_holds(line))) refuse = 1;
        if (ref && state->ref_pending && !state->ref_pending_unsure) refuse = 1;
        /* the correlator holds the line's timing while a job runs */
        if (slip || stuff) {
          int hold = gmb_cor_busy(line);
          if (hold > 0) refuse = 1;
          if (hold < 0) unsure = 1;
        }
        if ((train || epower || ref) && gmb_tseq_holds_feq(line)) refuse = 1;
        if (train || epower) {
          int busy = state->train_busy || state->epower_busy;
          if (busy || (train && epower)) refuse = 1;
          if (state->train_unsure || state->epower_unsure) unsure = 1;
        }
        if (ref && state->ref_pending_unsure) unsure = 1;
        if (bank && state->bank_settle > 0) unsure = 1;
        if (!accepted(expect, refusal_for(refuse, unsure, GMB_SKIP_REFUSAL_RACE), pslverr_seen))
          return;

        if (slip) state->slip_pending = 1;
        if (stuff) state->stuff_pending = 1;
        if (bank) state->bank_pending = 1;
        if (ref) gmb_framer_ref_send(line);
        gmb_regs_feq_start(line, train, epower);
      }
      return;

    case GMB_FRAME:
      if (!write) {
        gmb_expect_value(expect, state->frame);
        return;
      }
      value = merge(state->frame, wdata, strb) & GMB_FRAME_ALL_MASK;
      if (GMB_FIELD_GET(value, GMB_FRAME_LOG2N) < GMB_FRAME_LOG2N_MIN ||
          GMB_FIELD_GET(value, GMB_FRAME_LOG2N) > (uint32_t)gmb_m.log2n_max ||
          GMB_FIELD_GET(value, GMB_FRAME_CE) > GMB_FRAME_CE_MAX) {
        expect->error = 1;
        return;
      }
      if (gmb_tseq_holds_feq(line)) {
        expect->error = 1;
        return;
      }
      if (!accepted(expect, cor_refusal(gmb_cor_busy(line)), pslverr_seen)) return;
      state->frame = value;
      return;

    case GMB_OFFSET:
      if (!write) {
        gmb_expect_value(expect, 0);
        return;
      }
      if (!full || state->offset_pending || gmb_tseq_busy(line)) {
        expect->error = 1;
        return;
      }
      if (!accepted(expect, cor_refusal(gmb_cor_busy(line)), pslverr_seen)) return;
      state->offset_pending = 1;
      state->offset_value = (int)GMB_FIELD_GET(wdata, GMB_OFFSET_VALUE);
      return;

    case GMB_TEQ:
      if (write)
        state->teq_shift = merge(state->teq_shift, wdata, strb) & GMB_TEQ_SHIFT_MASK;
      else
        gmb_expect_value(expect, state->teq_shift);
      return;

    case GMB_SLOPE:
      if (write)
        state->slope = merge(state->slope, wdata, strb);
      else
        gmb_expect_value(expect, state->slope);
      return;

    case GMB_VCXO:
      if (write && (state->ctrl & GMB_CTRL_TRACK_MASK)) {
        expect->error = 1;
        return;
      }
      if (write)
        state->vcxo = merge(state->vcxo, wdata, strb) & GMB_VCXO_WORD_MASK;
      else
        gmb_expect_value(expect, state->vcxo);
      return;

    case GMB_LOAD_SWAP:
      if (!write) {
        gmb_expect_value(expect, state->load_swap);
        return;
      }
      if (!full || state->load_armed || gmb_tseq_holds_feq(line)) {
        expect->error = 1;
        return;
      }
      state->load_swap = wdata & GMB_LOAD_SWAP_SEQ_MASK;
      state->load_armed = 1;
      state->load_target = (int)state->load_swap;
      return;

    case GMB_STATUS:
      if (write) {
        expect->error = 1;
        return;
      }
      gmb_expect_value(expect, line_status(line));
      if (!gmb_m.quiescent) {
        /* generation changes only with the soft-reset write itself */
        expect->known = GMB_STATUS_GEN_MASK;
        gmb_model_skip(GMB_SKIP_TIMED_READ);
      }
      if (state->ref_pending_unsure) expect->known &= ~GMB_STATUS_REF_PENDING_MASK;
      return;

    case GMB_SEQ:
      if (write) {
        expect->error = 1;
        return;
      }
      gmb_expect_value(expect, GMB_FIELD_PUT(state->seq, GMB_SEQ_SEQ) |
                               GMB_FIELD_PUT(state->ref_count, GMB_SEQ_REF_COUNT));
      if (state->ref_count_unsure) expect->known &= ~GMB_SEQ_REF_COUNT_MASK;
      timed_read(expect);
      return;

    case GMB_LINE_IRQ_STATUS:
      if (write) {
        irq_write(state->irq, GMB_IRQ_LINE_BITS, wdata & gmb_strobe_mask(strb) & GMB_LINE_IRQ_ALL_MASK);
        return;
      }
      line_irq_read(line, &value, &known);
      expect->data = value;
      expect->known = known | ~GMB_LINE_IRQ_ALL_MASK;
      timed_read(expect);
      return;

    case GMB_LINE_IRQ_ENABLE:
      if (write)
        state->irq_enable = merge(state->irq_enable, wdata, strb) & GMB_LINE_IRQ_ALL_MASK;
      else
        gmb_expect_value(expect, state->irq_enable);
      return;

    case GMB_DROP_COUNT:
    case GMB_SENT_COUNT:
    case GMB_STUFF_REFUSED_COUNT:
      if (write) {
        expect->error = 1;
        return;
      }
      if (offset == GMB_DROP_COUNT) {
        gmb_expect_value(expect, state->drop_count);
        if (gmb_framer_open_symbol(line)) {
          expect->drop_range = 1;
          gmb_model_skip(GMB_SKIP_DROP_OPEN);
        }
      } else if (offset == GMB_SENT_COUNT) {
        gmb_expect_value(expect, state->sent_count);
      } else {
        gmb_expect_value(expect, state->stuff_refused_count);
      }
      timed_read(expect);
      return;

    case GMB_COR_CFG0:
    case GMB_COR_CFG1: {
      uint32_t *reg = offset == GMB_COR_CFG0 ? &state->cor_cfg0 : &state->cor_cfg1;
      uint32_t fields = offset == GMB_COR_CFG0 ? GMB_COR_CFG0_ALL_MASK : GMB_COR_CFG1_ALL_MASK;
      int busy;
      if (!write) {
        gmb_expect_value(expect, *reg);
        return;
      }
      value = merge(*reg, wdata, strb) & fields;
      if (offset == GMB_COR_CFG0 && !gmb_cor_cfg0_valid(value)) {
        expect->error = 1;
        return;
      }
      busy = gmb_cor_busy(line);
      if (!accepted(expect, cor_refusal(busy), pslverr_seen)) return;
      *reg = value;
      return;
    }

    case GMB_COR_CMD:
      if (!write) {
        gmb_expect_value(expect, 0);
        return;
      }
      if (!full || gmb_train_holds(line)) {
        expect->error = 1;
        return;
      }
      if (wdata & GMB_COR_CMD_START_MASK) gmb_cor_start(line, state->cor_cfg0, state->cor_cfg1);
      return;

    case GMB_COR_STATUS:
      if (write) {
        expect->error = 1;
        return;
      }
      expect->data = gmb_cor_status(line, &expect->known);
      if (expect->known != 0xFFFFFFFFu) gmb_model_skip(GMB_SKIP_COR_TIMING);
      return;

    case GMB_FEQ_ADAPT:
      if (write) {
        uint32_t old = state->feq_adapt;
        state->feq_adapt = merge(old, wdata, strb) & GMB_FEQ_ADAPT_STEP_MASK;
        if (state->feq_adapt != old && (state->ctrl & GMB_CTRL_ADAPT_MASK) && !gmb_m.quiescent) {
          memset(state->coef_known, 0, sizeof state->coef_known);
          gmb_model_skip(GMB_SKIP_FEQ_RACE);
        }
      } else {
        gmb_expect_value(expect, state->feq_adapt);
      }
      return;

    case GMB_FEQ_EPOWER:
      if (!write) {
        gmb_expect_value(expect, state->feq_epower);
        return;
      }
      if (!accepted(expect, refusal(state->epower_busy, state->epower_unsure), pslverr_seen))
        return;
      state->feq_epower = merge(state->feq_epower, wdata, strb) & GMB_FEQ_EPOWER_LOG2_SYMBOLS_MASK;
      return;

    case GMB_FEQ_TRAIN:
    case GMB_FEQ_SCALE: {
      uint32_t *reg = offset == GMB_FEQ_TRAIN ? &state->feq_train : &state->feq_scale;
      uint32_t fields = offset == GMB_FEQ_TRAIN
                            ? (GMB_FEQ_TRAIN_LOG2_SYMBOLS_MASK | GMB_FEQ_TRAIN_EPOCH_MASK)
                            : (GMB_FEQ_SCALE_MANTISSA_MASK | GMB_FEQ_SCALE_EXPONENT_MASK);
      if (!write) {
        gmb_expect_value(expect, *reg);
        return;
      }
      if (offset == GMB_FEQ_TRAIN && gmb_tseq_holds_feq(line)) {
        expect->error = 1;
        return;
      }
      if (!accepted(expect, refusal(state->train_busy, state->train_unsure), pslverr_seen)) return;
      *reg = merge(*reg, wdata, strb) & fields;
      return;
    }

    case GMB_FEQ_TRAIN_STATUS:
      if (write) {
        expect->error = 1;
        return;
      }
      gmb_expect_value(expect,
                   GMB_FIELD_PUT(state->train_zero_count < 0 ? 0 : state->train_zero_count,
                                 GMB_FEQ_TRAIN_STATUS_ZERO_COUNT) |
                       GMB_FIELD_PUT(state->train_symbols, GMB_FEQ_TRAIN_STATUS_SYMBOLS));
      if (state->train_zero_count < 0) expect->known &= ~GMB_FEQ_TRAIN_STATUS_ZERO_COUNT_MASK;
      timed_read(expect);
      return;

    default:
      expect->error = 1;
      return;
  }
}

/* Coefficient entry as the register view shows it */
static void coef_words(const gmb_coef_t *coef, uint32_t *low, uint32_t *high) {
  int cr = (int)(coef->re >> GMB_COEF_GUARD_BITS);
  int ci = (int)(coef->im >> GMB_COEF_GUARD_BITS);
  *low = (uint32_t)cr;
  *high = ((uint32_t)ci & 0x00FFFFFFu) | GMB_FIELD_PUT(coef->exp, GMB_FCOEF_EXP);
}

static void coef_read(const gmb_line_t *state, int tone, expect_t *expect) {
  uint32_t low;
  uint32_t high;

  if (!state->coef_known[tone] ||
      (state->coef_recent[tone] && !gmb_m.quiescent && !state->coef_prev_known[tone])) {
    expect_unknown_entry(expect, GMB_SKIP_UNKNOWN_TABLE);
    return;
  }
  expect->keeps_snapshot = 1;
  coef_words(&state->coef[tone], &low, &high);
  expect_choice(expect, low, high);
  if (state->coef_recent[tone] && !gmb_m.quiescent) {
    coef_words(&state->coef_prev[tone], &low, &high);
    expect_choice(expect, low, high);
  }
}

/* Accumulator pair as the current view shows it, or 0 when the entry was
   written in the other view */
static int acc_pair(const gmb_line_t *state, const gmb_acc_t *acc, int pair, uint64_t *value) {
  if (!state->acc_sums) {
    if (pair == 1) {
      *value = 0;
      return 1;
    }
    *value = (uint64_t)acc->a;
    return acc->kind == GMB_ACC_POWER;
  }
  *value = (uint64_t)(pair == 0 ? acc->a : acc->b);
  return acc->kind == GMB_ACC_SUMS;
}

static void acc_read(const gmb_line_t *state, int tone, int pair, expect_t *expect) {
  uint64_t value;
  int fresh = state->acc_recent[tone] && !gmb_m.quiescent;

  if (!state->acc_sums && pair == 1) {
    expect->keeps_snapshot = 1;
    expect_choice(expect, 0, 0);
    return;
  }
  if (!state->acc_known[tone] || !acc_pair(state, &state->acc[tone], pair, &value) ||
      (fresh && !state->acc_prev_known[tone])) {
    expect_unknown_entry(expect, GMB_SKIP_UNKNOWN_TABLE);
    return;
  }
  expect->keeps_snapshot = 1;
  expect_choice(expect, (uint32_t)value, (uint32_t)(value >> 32));
  if (fresh) {
    if (!acc_pair(state, &state->acc_prev[tone], pair, &value)) {
      expect_unknown_entry(expect, GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    expect_choice(expect, (uint32_t)value, (uint32_t)(value >> 32));
  }
}

/* Line tables */
static void line_table(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                       int pslverr_seen, expect_t *expect) {
  gmb_line_t *state = &gmb_m.line[line];
  int n_max = gmb_n_max();
  int enabled = line_enabled(line);

  if (write && strb != 0xF) {
    expect->error = 1;
    return;
  }

  /* Pilot tracker registers */
  if (offset >= GMB_TRK && offset < GMB_TRK + GMB_TRK_WINDOW_BYTES) {
    int error;
    uint32_t data;
    uint32_t known;
    int word = (int)((offset - GMB_TRK) / 4);
    gmb_track_access(line, word, write, wdata, &error, &data, &known);
    expect->error = error;
    if (write && !error && (offset == GMB_TRK_PILOT0 || offset == GMB_TRK_PILOT1))
      gmb_train_pilot_write(line);
    if (!write && !error) {
      expect->data = data;
      expect->known = known;
    }
    return;
  }

  /* TEQ banks and gains */
  if (offset >= GMB_TEQ_BANK0 && offset < GMB_FEQ_GAIN) {
    int bank = offset >= GMB_TEQ_BANK1;
    int tap = (int)((offset - GMB_TEQ_BANK(bank)) / 4);
    if (!write) {
      gmb_expect_value(expect, (uint32_t)state->teq_tap[bank][tap]);
      return;
    }
    if ((enabled && bank == state->active_bank) || state->bank_pending ||
        (bank != state->active_bank && gmb_train_holds(line))) {
      expect->error = 1;
      return;
    }
    if (state->bank_settle > 0) {
      gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
      expect->error = -1;
      if (pslverr_seen) return;
    }
    state->teq_tap[bank][tap] = gmb_sext(wdata, GMB_TEQ_COEF_WIDTH);
    return;
  }
  if (offset >= GMB_FEQ_GAIN && offset < GMB_FEQ_GAIN + 4 * GMB_FEQ_GAIN_WORDS) {
    int bits = (int)((offset - GMB_FEQ_GAIN) / 4);
    if (!write) {
      gmb_expect_value(expect, (uint32_t)state->gain[bits]);
      return;
    }
    state->gain[bits] = gmb_sext(wdata, GMB_FEQ_GAIN_WIDTH);
    return;
  }

  /* Bit loading banks */
  if ((offset >= GMB_LOAD_BANK0 && offset < GMB_LOAD_BANK0 + 4u * (uint32_t)(n_max / 16)) ||
      (offset >= GMB_LOAD_BANK1 && offset < GMB_LOAD_BANK1 + 4u * (uint32_t)(n_max / 16))) {
    int bank = offset >= GMB_LOAD_BANK1;
    int index = (int)((offset - GMB_LOAD_BANK(bank)) / 4);
    if (!write) {
      if (state->load_known[bank][index])
        gmb_expect_value(expect, state->load[bank][index]);
      else
        gmb_model_skip(GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    if ((enabled && bank == state->load_bank) || (bank != state->load_bank && state->load_armed)) {
      expect->error = 1;
      return;
    }
    state->load[bank][index] = wdata;
    state->load_known[bank][index] = 1;
    return;
  }

  /* Reference window */
  if (offset >= GMB_REF && offset < GMB_REF + 4u * (uint32_t)(n_max / 2)) {
    int index = (int)((offset - GMB_REF) / 4);
    if (!write) {
      if (state->ref_known[index])
        gmb_expect_value(expect, state->ref[index]);
      else
        gmb_model_skip(GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    if (state->ref_pending && !state->ref_pending_unsure) {
      expect->error = 1;
      return;
    }
    if (state->ref_pending_unsure) {
      gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
      expect->error = -1;
      if (pslverr_seen) return;
    }
    state->ref[index] = wdata;
    state->ref_known[index] = 1;
    return;
  }

  /* FEQ coefficients, two words per tone */
  if (offset >= GMB_FCOEF && offset < GMB_FCOEF + 4u * (uint32_t)n_max) {
    int tone = (int)((offset - GMB_FCOEF) / 8);
    int second = ((offset - GMB_FCOEF) / 4) & 1;

    if (!write) {
      if (second) {
        expect_snapshot(expect, GMB_SKIP_UNKNOWN_TABLE);
        return;
      }
      coef_read(state, tone, expect);
      return;
    }

    {
      int busy = gmb_feq_coef_busy(line);
      int adapt = (state->ctrl & GMB_CTRL_ADAPT_MASK) != 0;
      if (!accepted(expect, refusal(adapt || busy > 0, busy < 0), pslverr_seen)) return;
    }
    if (!second) {
      gmb_m.staging = wdata;
      return;
    }
    state->coef[tone].re = (int64_t)gmb_sext(gmb_m.staging, GMB_FCOEF_MANTISSA_WIDTH)
                           << GMB_COEF_GUARD_BITS;
    state->coef[tone].im = (int64_t)gmb_sext(wdata, GMB_FCOEF_MANTISSA_WIDTH)
                           << GMB_COEF_GUARD_BITS;
    state->coef[tone].exp = (int)GMB_FIELD_GET(wdata, GMB_FCOEF_EXP);
    state->coef_known[tone] = 1;
    state->coef_recent[tone] = 0;
    return;
  }

  /* FEQ accumulators, four words per tone, read-only */
  if (offset >= GMB_FACC && offset < GMB_FACC + 8u * (uint32_t)n_max) {
    int word_index = (int)((offset - GMB_FACC) / 4);
    if (write) {
      expect->error = 1;
      return;
    }
    if (word_index & 1) {
      expect_snapshot(expect, GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    acc_read(state, word_index / 4, (word_index / 2) & 1, expect);
    return;
  }

  /* Correlations, two words per entry */
  if (offset >= GMB_COR_TABLE && offset < GMB_COR_TABLE + 8u * GMB_COR_WORDS) {
    int entry = (int)((offset - GMB_COR_TABLE) / 8);
    int second = ((offset - GMB_COR_TABLE) / 4) & 1;
    int64_t values[2];
    int count;
    int index;

    if (!write) {
      if (second) {
        expect_snapshot(expect, GMB_SKIP_UNKNOWN_TABLE);
        return;
      }
      count = gmb_cor_word(line, entry, values);
      if (count == 0) {
        expect_unknown_entry(expect, GMB_SKIP_COR_TIMING);
        return;
      }
      expect->keeps_snapshot = 1;
      for (index = 0; index < count; index++)
        expect_choice(expect, (uint32_t)values[index], (uint32_t)(values[index] >> 32));
      return;
    }
    if (gmb_train_holds(line)) {
      expect->error = 1;
      return;
    }
    if (!accepted(expect, cor_refusal(gmb_cor_busy(line)), pslverr_seen)) return;
    if (!second) {
      gmb_m.staging = wdata;
      return;
    }
    {
      uint64_t raw = ((uint64_t)(wdata & 0xFFFFu) << 32) | gmb_m.staging;
      uint64_t sign = (uint64_t)1 << 47;
      gmb_cor_write(line, entry, (int64_t)(raw ^ sign) - (int64_t)sign);
    }
    return;
  }

  expect->error = 1;
}

/* Global registers */
static void global_register(uint32_t offset, int write, uint32_t wdata, int strb,
                            expect_t *expect) {
  uint32_t value;
  uint32_t known;
  int line;

  switch (offset) {
    case GMB_ID:
    case GMB_BUILD:
    case GMB_IRQ_LINES:
    case GMB_DESC_SKIPPED_COUNT:
    case GMB_SYM_UNMATCHED_COUNT:
    case GMB_SYM_SHORT_COUNT:
    case GMB_SYM_LONG_COUNT:
    case GMB_REC_MISSING_COUNT:
    case GMB_AFE_OVERRUN_COUNT:
      if (write) {
        expect->error = 1;
        return;
      }
      break;
    case GMB_SCRATCH:
      if (write)
        gmb_m.scratch = merge(gmb_m.scratch, wdata, strb);
      else
        gmb_expect_value(expect, gmb_m.scratch);
      return;
    case GMB_GLOBAL_IRQ_STATUS:
      if (write) {
        irq_write(gmb_m.girq, GMB_GIRQ_BITS, wdata & gmb_strobe_mask(strb));
        return;
      }
      irq_read(gmb_m.girq, GMB_GIRQ_BITS, &value, &known);
      expect->data = value;
      expect->known = (known | ~GMB_GLOBAL_IRQ_ALL_MASK) & ~GMB_GLOBAL_IRQ_AFE_OVERRUN_MASK;
      gmb_model_skip(GMB_SKIP_AFE_OVERRUN);
      timed_read(expect);
      return;
    case GMB_GLOBAL_IRQ_ENABLE:
      if (write)
        gmb_m.girq_enable = merge(gmb_m.girq_enable, wdata, strb) & GMB_GLOBAL_IRQ_ALL_MASK;
      else
        gmb_expect_value(expect, gmb_m.girq_enable);
      return;
    default:
      expect->error = 1;
      return;
  }

  /* read-only registers */
  switch (offset) {
    case GMB_ID:
      gmb_expect_value(expect, GMB_ID_VALUE);
      return;
    case GMB_BUILD:
      gmb_expect_value(expect, GMB_FIELD_PUT(gmb_m.num_lines, GMB_BUILD_LINES) |
                               GMB_FIELD_PUT(gmb_m.log2n_max, GMB_BUILD_LOG2N_MAX) |
                               GMB_FIELD_PUT(gmb_m.samples_per_beat, GMB_BUILD_SAMPLES_PER_BEAT));
      return;
    case GMB_IRQ_LINES:
      gmb_expect_value(expect, 0);
      for (line = 0; line < gmb_m.num_lines; line++) {
        uint32_t enable = gmb_m.line[line].irq_enable;
        uint32_t tseq_set;
        uint32_t tseq_unknown;
        line_irq_read(line, &value, &known);
        gmb_train_irq_lines(line, &tseq_set, &tseq_unknown);
        if ((value & enable) != 0 || tseq_set != 0)
          expect->data |= 1u << line;
        else if ((known & enable) != enable || tseq_unknown != 0)
          expect->known &= ~(1u << line);
      }
      /* a global bit does not show in IRQ_LINES */
      timed_read(expect);
      return;
    case GMB_DESC_SKIPPED_COUNT:
      gmb_expect_value(expect, gmb_m.desc_skipped_count);
      break;
    case GMB_SYM_UNMATCHED_COUNT:
      gmb_expect_value(expect, gmb_m.sym_unmatched_count);
      break;
    case GMB_SYM_SHORT_COUNT:
      gmb_expect_value(expect, gmb_m.sym_short_count);
      break;
    case GMB_SYM_LONG_COUNT:
      gmb_expect_value(expect, gmb_m.sym_long_count);
      break;
    case GMB_REC_MISSING_COUNT:
      gmb_expect_value(expect, gmb_m.rec_missing_count);
      break;
    default:
      gmb_model_skip(GMB_SKIP_AFE_OVERRUN);
      return;
  }
  timed_read(expect);
}

int gmb_m_apb(int write, int addr, int wdata, int strb, int prdata_seen, int pslverr_seen) {
  uint32_t address = (uint32_t)addr & 0x1FFFFFu;
  expect_t expect;
  uint32_t seen = (uint32_t)prdata_seen;
  int mismatch = 0;

  memset(&expect, 0, sizeof expect);
  strb &= 0xF;
  write = write != 0;
  pslverr_seen = pslverr_seen != 0;

  if (address & 3u) {
    expect.error = 1;
  } else if (address >= GMB_GLOBAL_BASE) {
    global_register(address - GMB_GLOBAL_BASE, write, (uint32_t)wdata, strb, &expect);
  } else {
    int line = (int)(address / GMB_LINE_STRIDE);
    uint32_t offset = address % GMB_LINE_STRIDE;
    if (!gmb_line_valid(line))
      expect.error = 1;
    else if (offset < 0x100)
      line_register(line, offset, write, (uint32_t)wdata, strb, seen, pslverr_seen, &expect);
    else
      line_table(line, offset, write, (uint32_t)wdata, strb, pslverr_seen, &expect);
  }

  gmb_m.checks++;
  if (expect.error >= 0 && expect.error != pslverr_seen) {
    gmb_model_error("APB %s 0x%06x: pslverr %d, expected %d", write ? "write" : "read", address,
                    pslverr_seen, expect.error);
    return 1;
  }
  if (write || pslverr_seen) return 0;

  /* a read of a two-word entry must be one of the values the model allows */
  if (expect.choices > 0) {
    int index;
    int kept = 0;
    for (index = 0; index < expect.choices; index++)
      if (expect.choice[index] == seen) {
        if (expect.keeps_snapshot) gmb_m.snapshot[kept++] = expect.choice_high[index];
        else kept++;
      }
    if (kept == 0) {
      gmb_model_error("APB read 0x%06x: prdata 0x%08x, expected 0x%08x%s", address, seen,
                      expect.choice[0], expect.choices > 1 ? " or the value before the last write"
                                                           : "");
      if (expect.keeps_snapshot) gmb_m.snapshot_count = 0;
      return 1;
    }
    if (expect.keeps_snapshot) gmb_m.snapshot_count = kept;
    return 0;
  }
  if (expect.keeps_snapshot) gmb_m.snapshot_count = 0;

  if (expect.drop_range)
    mismatch = seen != expect.data && seen != expect.data + 1;
  else
    mismatch = ((seen ^ expect.data) & expect.known) != 0;
  if (mismatch) {
    gmb_model_error("APB read 0x%06x: prdata 0x%08x, expected 0x%08x%s (known bits 0x%08x)",
                    address, seen, expect.data, expect.drop_range ? " or one more" : "",
                    expect.known);
    return 1;
  }
  return 0;
}
